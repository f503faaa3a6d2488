[tasks]
bmc
reach

[options]
bmc: mode bmc
bmc: depth 13
reach: mode cover
reach: depth 13
timeout 390

[engines]
bmc: abc bmc3
reach: smtbmc yices

[script]
read_slang -I . --top kl_fv_evb_top kl_fv_evb_top.sv kl_evb.v kl_lib_fifo.v kl_lib_ffs.v kl_fv_ram_sp_free.sv kl_fv_evb.sv kl_fv_evb_env.sv kl_fv_start.sv
prep -top kl_fv_evb_top
async2sync
# Make constant x bits free inputs, because the AIGER writer refuses them
flatten
opt -full
techmap
opt -fast
setundef -anyseq

[files]
kl_fv_evb_top.sv
../../rtl/slice/kl_evb.v
../../rtl/lib/kl_lib_fifo.v
../../rtl/lib/kl_lib_ffs.v
kl_fv_ram_sp_free.sv
../../rtl/include/kl_params.vh
../../rtl/include/kl_msg.vh
../../rtl/include/kl_tag_defs.vh
../../rtl/include/kl_err_defs.vh
../../rtl/include/kl_slice_defs.vh
kl_fv_evb.sv
kl_fv_evb_env.sv
kl_fv_start.sv
