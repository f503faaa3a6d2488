[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . -G NUM_SLICES=2 -G NUM_CORES=4 --top kl_fab_ddat kl_fab_ddat.v kl_lib_ffs.v fab_ddat_hold.sv
prep -top kl_fab_ddat
async2sync

[files]
fab_ddat_hold.sv
../../../rtl/top/kl_fab_ddat.v
../../../rtl/lib/kl_lib_ffs.v
../../../rtl/include/kl_params.vh
../../../rtl/include/kl_msg.vh
../../../rtl/include/kl_slice_defs.vh
