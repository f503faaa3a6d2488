[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . -G NUM_SLICES=2 --top kl_stash_issue kl_stash_issue.v stash_op_write.sv
prep -top kl_stash_issue
async2sync

[files]
stash_op_write.sv
../../../rtl/top/kl_stash_issue.v
../../../rtl/include/kl_params.vh
../../../rtl/include/kl_msg.vh
../../../rtl/include/kl_stash_defs.vh
