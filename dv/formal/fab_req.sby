[tasks]
s1 slices1
s2 slices2

[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
slices1: read_slang -I . -G NUM_SLICES=1 -G NUM_SETS=64 -G NUM_WAYS=8 -G NUM_CORES=4 --top kl_fab_req kl_fab_req.v kl_fab_credit.v kl_hash.v kl_lib_fifo.v kl_fv_credit.sv kl_fv_fab_req.sv kl_fv_core_env.sv kl_fv_start.sv fab_req_bind.sv
slices2: read_slang -I . -G NUM_SLICES=2 -G NUM_SETS=64 -G NUM_WAYS=8 -G NUM_CORES=4 --top kl_fab_req kl_fab_req.v kl_fab_credit.v kl_hash.v kl_lib_fifo.v kl_fv_credit.sv kl_fv_fab_req.sv kl_fv_core_env.sv kl_fv_start.sv fab_req_bind.sv
prep -top kl_fab_req
async2sync

[files]
../../rtl/top/kl_fab_req.v
../../rtl/top/kl_fab_credit.v
../../rtl/top/kl_hash.v
../../rtl/lib/kl_lib_fifo.v
../../rtl/include/kl_params.vh
../../rtl/include/kl_msg.vh
kl_fv_credit.sv
kl_fv_fab_req.sv
kl_fv_core_env.sv
kl_fv_start.sv
fab_req_bind.sv
