[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . -G NUM_SLICES=2 --top kl_stash_wr kl_stash_wr.v kl_hash.v kl_lib_ffs.v kl_lib_fifo.v kl_lib_rr_arb.v kl_lib_ram_1r1w.v kl_lib_ram_1r1w_macro.v fakeregfile_64x64.v fakeregfile_32x46.v fakeregfile_128x64.v stash_slot_tail.sv
prep -top kl_stash_wr
async2sync

[files]
stash_slot_tail.sv
../../../rtl/top/kl_stash_wr.v
../../../rtl/top/kl_hash.v
../../../rtl/lib/kl_lib_ffs.v
../../../rtl/lib/kl_lib_fifo.v
../../../rtl/lib/kl_lib_rr_arb.v
../../../rtl/lib/kl_lib_ram_1r1w.v
../../../rtl/lib/kl_lib_ram_1r1w_macro.v
../../../rtl/lib/sim/fakeregfile_64x64.v
../../../rtl/lib/sim/fakeregfile_32x46.v
../../../rtl/lib/sim/fakeregfile_128x64.v
../../../rtl/include/kl_params.vh
../../../rtl/include/kl_msg.vh
../../../rtl/include/kl_stash_defs.vh
../../../rtl/include/kl_stash_fn.vh
../../../rtl/include/kl_lib_ram_pick.vh
../../../rtl/include/kl_lib_ram_regfile_kinds.vh
