[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang -I . --top kl_fv_chain_top kl_fv_chain_top.sv kl_trk_chain.v kl_lib_ffs.v kl_fv_pool.sv kl_fv_pool_env.sv kl_fv_start.sv
prep -top kl_fv_chain_top
async2sync
# Make constant x bits free inputs, because the AIGER writer refuses them
flatten
opt -full
techmap
opt -fast
setundef -anyseq

[files]
kl_fv_chain_top.sv
../../rtl/slice/kl_trk_chain.v
../../rtl/lib/kl_lib_ffs.v
../../rtl/include/kl_params.vh
../../rtl/include/kl_msg.vh
../../rtl/include/kl_slice_defs.vh
kl_fv_pool.sv
kl_fv_pool_env.sv
kl_fv_start.sv
