[tasks]
prove
reach

[options]
prove: mode prove
reach: mode cover
reach: depth 4
timeout 120

[engines]
prove: abc pdr
reach: smtbmc yices

[script]
read_slang -I . --top kl_fv_pipe_top kl_fv_pipe_top.sv kl_pipe_hit.v kl_pipe_mnt.v kl_pipe_res.v kl_pipe_line.v kl_fv_dir.sv kl_fv_dir_env.sv kl_fv_start.sv dir_bind.sv
prep -top kl_fv_pipe_top
async2sync
# Make constant x bits free inputs, because the AIGER writer refuses them
flatten
opt -full
techmap
opt -fast
setundef -anyseq

[files]
kl_fv_pipe_top.sv
../../rtl/slice/kl_pipe_hit.v
../../rtl/slice/kl_pipe_mnt.v
../../rtl/slice/kl_pipe_res.v
../../rtl/slice/kl_pipe_line.v
../../rtl/include/kl_params.vh
../../rtl/include/kl_msg.vh
../../rtl/include/kl_tag_defs.vh
../../rtl/include/kl_err_defs.vh
../../rtl/include/kl_slice_defs.vh
kl_fv_dir.sv
kl_fv_dir_env.sv
kl_fv_start.sv
dir_bind.sv
