[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . -G NUM_SLICES=1 -G NUM_SETS=64 -G NUM_WAYS=8 -G NUM_CORES=4 --top kl_trk_stash kl_trk_stash.v kl_trk_port.v kl_lib_ffs.v kl_lib_ram_1r1w.v kl_lib_ram_1r1w_macro.v fakeregfile_64x64.v fakeregfile_32x46.v fakeregfile_128x64.v stash_merge_stage.sv
prep -top kl_trk_stash
async2sync

[files]
stash_merge_stage.sv
../../../rtl/slice/kl_trk_stash.v
../../../rtl/slice/kl_trk_port.v
../../../rtl/lib/kl_lib_ffs.v
../../../rtl/lib/kl_lib_ram_1r1w.v
../../../rtl/lib/kl_lib_ram_1r1w_macro.v
../../../rtl/lib/sim/fakeregfile_64x64.v
../../../rtl/lib/sim/fakeregfile_32x46.v
../../../rtl/lib/sim/fakeregfile_128x64.v
../../../rtl/include/kl_params.vh
../../../rtl/include/kl_msg.vh
../../../rtl/include/kl_lib_ram_pick.vh
../../../rtl/include/kl_lib_ram_regfile_kinds.vh
