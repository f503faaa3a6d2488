[tasks]
bmc
reach

[options]
bmc: mode bmc
bmc: depth 16
reach: mode cover
reach: depth 16
reach: vcd off
timeout 600

[engines]
bmc: abc bmc3
reach: smtbmc bitwuzla

[script]
read_slang -I . -G NUM_SLICES=1 -G NUM_SETS=64 -G NUM_WAYS=8 -G NUM_CORES=4 --top kl_stash kl_stash.v kl_stash_wr.v kl_fv_stash_rd_idle.sv kl_stash_issue.v kl_hash.v kl_fab_credit.v kl_lib_fifo.v kl_lib_rr_arb.v kl_lib_ffs.v kl_lib_ram_1r1w.v kl_lib_ram_1r1w_macro.v fakeregfile_64x64.v fakeregfile_32x46.v fakeregfile_128x64.v kl_fv_stash.sv kl_fv_stash_line.sv kl_fv_stash_env.sv stash_bind.sv
prep -top kl_stash
async2sync

[files]
../../rtl/top/kl_stash.v
../../rtl/top/kl_stash_wr.v
kl_fv_stash_rd_idle.sv
../../rtl/top/kl_stash_issue.v
../../rtl/top/kl_hash.v
../../rtl/top/kl_fab_credit.v
../../rtl/lib/kl_lib_fifo.v
../../rtl/lib/kl_lib_rr_arb.v
../../rtl/lib/kl_lib_ffs.v
../../rtl/lib/kl_lib_ram_1r1w.v
../../rtl/lib/kl_lib_ram_1r1w_macro.v
../../rtl/lib/sim/fakeregfile_64x64.v
../../rtl/lib/sim/fakeregfile_32x46.v
../../rtl/lib/sim/fakeregfile_128x64.v
../../rtl/include/kl_params.vh
../../rtl/include/kl_msg.vh
../../rtl/include/kl_stash_defs.vh
../../rtl/include/kl_stash_fn.vh
../../rtl/include/kl_lib_ram_pick.vh
../../rtl/include/kl_lib_ram_regfile_kinds.vh
kl_fv_stash.sv
kl_fv_stash_line.sv
kl_fv_stash_env.sv
stash_bind.sv
