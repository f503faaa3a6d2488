[options]
mode prove
timeout 120

[engines]
abc pdr

[script]
read_slang -I . --top kl_fv_fin_top kl_fv_fin_top.sv kl_trk_fin.v kl_fv_fin.sv kl_fv_fin_env.sv kl_fv_start.sv
prep -top kl_fv_fin_top
async2sync

[files]
kl_fv_fin_top.sv
../../rtl/slice/kl_trk_fin.v
../../rtl/include/kl_params.vh
../../rtl/include/kl_msg.vh
../../rtl/include/kl_tag_defs.vh
../../rtl/include/kl_slice_defs.vh
kl_fv_fin.sv
kl_fv_fin_env.sv
kl_fv_start.sv
