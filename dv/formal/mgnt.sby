[tasks]
grant
hold
order
classes
order_bmc
classes_bmc

[options]
grant: mode prove
hold: mode prove
order: mode prove
classes: mode prove
order_bmc: mode bmc
order_bmc: depth 11
classes_bmc: mode bmc
classes_bmc: depth 40
timeout 300

[engines]
grant: abc pdr
hold: abc pdr
order: abc pdr
classes: abc pdr
order_bmc: abc bmc3
classes_bmc: abc bmc3

[script]
grant: read_slang -I . -D KL_TRK_NUM=8 -D KL_FV_CLASSES=4 -D KL_FV_CHECKS=1 -D KL_FV_LINE_FREE=38 -D KL_FV_ALLOW_FALL=0 --top kl_trk_mgnt kl_trk_mgnt.v kl_lib_ffs.v kl_fv_mgnt.sv kl_fv_mgnt_env.sv mgnt_bind.sv
hold: read_slang -I . -D KL_TRK_NUM=4 -D KL_FV_CLASSES=4 -D KL_FV_CHECKS=0 -D KL_FV_LINE_FREE=38 -D KL_FV_ALLOW_FALL=1 --top kl_trk_mgnt kl_trk_mgnt.v kl_lib_ffs.v kl_fv_mgnt.sv kl_fv_mgnt_env.sv mgnt_bind.sv
order: read_slang -I . -D KL_TRK_NUM=4 -D KL_FV_CLASSES=4 -D KL_FV_CHECKS=2 -D KL_FV_LINE_FREE=0 -D KL_FV_ALLOW_FALL=0 --top kl_trk_mgnt kl_trk_mgnt.v kl_lib_ffs.v kl_fv_mgnt.sv kl_fv_mgnt_env.sv mgnt_bind.sv
classes: read_slang -I . -D KL_TRK_NUM=4 -D KL_FV_CLASSES=4 -D KL_FV_CHECKS=4 -D KL_FV_LINE_FREE=0 -D KL_FV_ALLOW_FALL=0 --top kl_trk_mgnt kl_trk_mgnt.v kl_lib_ffs.v kl_fv_mgnt.sv kl_fv_mgnt_env.sv mgnt_bind.sv
order_bmc: read_slang -I . -D KL_TRK_NUM=8 -D KL_FV_CLASSES=4 -D KL_FV_CHECKS=10 -D KL_FV_LINE_FREE=0 -D KL_FV_ALLOW_FALL=0 --top kl_trk_mgnt kl_trk_mgnt.v kl_lib_ffs.v kl_fv_mgnt.sv kl_fv_mgnt_env.sv mgnt_bind.sv
classes_bmc: read_slang -I . -D KL_TRK_NUM=8 -D KL_FV_CLASSES=4 -D KL_FV_CHECKS=4 -D KL_FV_LINE_FREE=0 -D KL_FV_ALLOW_FALL=0 --top kl_trk_mgnt kl_trk_mgnt.v kl_lib_ffs.v kl_fv_mgnt.sv kl_fv_mgnt_env.sv mgnt_bind.sv
prep -top kl_trk_mgnt
async2sync
# Make constant x bits free inputs, because the AIGER writer refuses them
flatten
opt -full
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/slice/kl_trk_mgnt.v
../../rtl/lib/kl_lib_ffs.v
../../rtl/include/kl_params.vh
kl_fv_mgnt.sv
kl_fv_mgnt_env.sv
mgnt_bind.sv
