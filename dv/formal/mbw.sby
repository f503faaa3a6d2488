[tasks]
lo
hi

[options]
mode prove
depth 2
timeout 300

[engines]
smtbmc bitwuzla

[script]
lo: read_slang -I . -D KL_FV_WAIT_CLASSES=16'h00FF --top kl_mbw kl_mbw.v kl_fv_mbw.sv kl_fv_mbw_env.sv mbw_bind.sv
hi: read_slang -I . -D KL_FV_WAIT_CLASSES=16'hFF00 --top kl_mbw kl_mbw.v kl_fv_mbw.sv kl_fv_mbw_env.sv mbw_bind.sv
prep -top kl_mbw
async2sync

[files]
../../rtl/slice/kl_mbw.v
../../rtl/include/kl_params.vh
../../rtl/include/kl_msg.vh
../../rtl/include/kl_regmap.vh
../../rtl/include/kl_slice_defs.vh
kl_fv_mbw.sv
kl_fv_mbw_env.sv
mbw_bind.sv
