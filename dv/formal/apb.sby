[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang -I . --top kl_fv_regs_top kl_regs.v kl_sregs.v kl_fv_apb.sv kl_fv_apb_env.sv kl_fv_regs_top.sv regs_bind.sv
prep -top kl_fv_regs_top
async2sync

[files]
../../rtl/top/kl_regs.v
../../rtl/slice/kl_sregs.v
../../rtl/include/kl_params.vh
../../rtl/include/kl_msg.vh
../../rtl/include/kl_slice_defs.vh
../../rtl/include/kl_regmap.vh
../../rtl/include/kl_tag_defs.vh
../../rtl/include/kl_err_defs.vh
../../rtl/include/kl_lib_secded.vh
kl_fv_apb.sv
kl_fv_apb_env.sv
kl_fv_regs_top.sv
regs_bind.sv
