[tasks]
pool
order
serial
wake
cover
class

[options]
pool: mode prove
order: mode bmc
order: depth 22
serial: mode bmc
serial: depth 28
wake: mode bmc
wake: depth 34
cover: mode cover
cover: depth 24
class: mode bmc
class: depth 18
timeout 300

[engines]
pool: abc pdr
order: smtbmc bitwuzla
serial: smtbmc bitwuzla
wake: smtbmc bitwuzla
cover: smtbmc yices
class: smtbmc bitwuzla

[script]
pool: read_slang -I . -D KL_TRK_NUM=8 -G LIVE=3 -G CHECKS=3 -G PROGRESS=0 -G WAKE_BOUND=0 --top kl_fv_order_top kl_fv_order_top.sv kl_trk_chain.v kl_lib_ffs.v kl_fv_chain_env.sv kl_fv_chain.sv kl_fv_pool.sv kl_fv_wake.sv kl_fv_start.sv
order: read_slang -I . -D KL_TRK_NUM=8 -G LIVE=3 -G CHECKS=4 -G PROGRESS=0 -G WAKE_BOUND=0 --top kl_fv_order_top kl_fv_order_top.sv kl_trk_chain.v kl_lib_ffs.v kl_fv_chain_env.sv kl_fv_chain.sv kl_fv_pool.sv kl_fv_wake.sv kl_fv_start.sv
serial: read_slang -I . -D KL_TRK_NUM=8 -G LIVE=3 -G CHECKS=4 -G PROGRESS=0 -G WAKE_BOUND=0 -G SETS=1 --top kl_fv_order_top kl_fv_order_top.sv kl_trk_chain.v kl_lib_ffs.v kl_fv_chain_env.sv kl_fv_chain.sv kl_fv_pool.sv kl_fv_wake.sv kl_fv_start.sv
class: read_slang -I . -D KL_TRK_NUM=8 -G LIVE=3 -G CHECKS=8 -G PROGRESS=0 -G WAKE_BOUND=0 -G SETS=1 --top kl_fv_order_top kl_fv_order_top.sv kl_trk_chain.v kl_lib_ffs.v kl_fv_chain_env.sv kl_fv_chain.sv kl_fv_pool.sv kl_fv_wake.sv kl_fv_start.sv
cover: read_slang -I . -D KL_TRK_NUM=8 -G LIVE=3 -G CHECKS=0 -G PROGRESS=0 -G WAKE_BOUND=0 -G SETS=1 --top kl_fv_order_top kl_fv_order_top.sv kl_trk_chain.v kl_lib_ffs.v kl_fv_chain_env.sv kl_fv_chain.sv kl_fv_pool.sv kl_fv_wake.sv kl_fv_start.sv
wake: read_slang -I . -D KL_TRK_NUM=8 -G LIVE=3 -G CHECKS=0 -G PROGRESS=1 -G RUN_BOUND=4 -G TAKE_BOUND=6 -G WAKE_BOUND=18 --top kl_fv_order_top kl_fv_order_top.sv kl_trk_chain.v kl_lib_ffs.v kl_fv_chain_env.sv kl_fv_chain.sv kl_fv_pool.sv kl_fv_wake.sv kl_fv_start.sv
prep -top kl_fv_order_top
async2sync
# Make constant x bits free inputs, because the AIGER writer refuses them
flatten
opt -full
techmap
opt -fast
setundef -anyseq

[files]
kl_fv_order_top.sv
../../rtl/slice/kl_trk_chain.v
../../rtl/lib/kl_lib_ffs.v
../../rtl/include/kl_params.vh
../../rtl/include/kl_msg.vh
../../rtl/include/kl_slice_defs.vh
kl_fv_chain_env.sv
kl_fv_chain.sv
kl_fv_pool.sv
kl_fv_wake.sv
kl_fv_start.sv
