[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . -G NUM_SLICES=2 -G NUM_SETS=64 -G NUM_WAYS=8 --top kl_mnt kl_mnt.v mnt_scope.sv
prep -top kl_mnt
async2sync

[files]
mnt_scope.sv
../../../rtl/top/kl_mnt.v
../../../rtl/include/kl_params.vh
../../../rtl/include/kl_msg.vh
../../../rtl/include/kl_regmap.vh
