[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . -G NUM_SLICES=2 -G NUM_SETS=64 -G NUM_WAYS=8 --top kl_mnt_walk kl_mnt_walk.v mnt_accept.sv
prep -top kl_mnt_walk
async2sync

[files]
mnt_accept.sv
../../../rtl/slice/kl_mnt_walk.v
../../../rtl/include/kl_params.vh
../../../rtl/include/kl_msg.vh
../../../rtl/include/kl_slice_defs.vh
../../../rtl/include/kl_regmap.vh
