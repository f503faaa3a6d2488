# One tracker entry with its flow start decode, every other input free but
# for the entry's input rules. The safe task proves retirement and the
# per-flow properties under those rules alone, unbounded, atomics and their
# re-run as a miss included, and that the re-run happens at most once per
# allocation. The bound task adds the limits (grant 2, memory
# 2, core 2, pipeline 2, data path 1, wake 2, one retry) and proves,
# unbounded, that an entry with any request but an atomic is busy for at most
# 38 cycles. The atomic task proves the same bound for atomics, without the
# re-run, which doubles it. The cover task shows a retirement of every action,
# one after a retry, and one 38 cycles after its allocation. The wide line and
# directory fields only reach compares with free inputs, so they are left to
# abc's cone of influence and not cut.
[tasks]
safe
bound
atomic
cover

[options]
safe: mode prove
bound: mode prove
atomic: mode prove
cover: mode cover
cover: depth 44
timeout 570

[engines]
safe: abc pdr
# Merge the flags that the checker keeps beside the entry's own before pdr
bound: abc scorr; pdr
atomic: abc scorr; pdr
cover: smtbmc yices

[script]
safe: read_slang -I . -G LIMITS=0 --top kl_fv_entry_top kl_fv_entry_top.sv kl_trk_start.v kl_trk_entry.v kl_trk_flow.v kl_trk_at.v kl_trk_step.v kl_trk_fin.v kl_fv_entry.sv kl_fv_start.sv
bound: read_slang -I . -G REFETCH=0 -G ATOMICS=0 -G LIMITS=1 -G LIM_GRANT=2 -G LIM_MEM=2 -G LIM_CORE=2 -G LIM_PIPE=2 -G LIM_DATA=1 -G LIM_WAKE=2 -G LIM_RETRY=1 --top kl_fv_entry_top kl_fv_entry_top.sv kl_trk_start.v kl_trk_entry.v kl_trk_flow.v kl_trk_at.v kl_trk_step.v kl_trk_fin.v kl_fv_entry.sv kl_fv_start.sv
atomic: read_slang -I . -G REFETCH=0 -G ATOMICS=1 -G LIMITS=1 -G LIM_GRANT=2 -G LIM_MEM=2 -G LIM_CORE=2 -G LIM_PIPE=2 -G LIM_DATA=1 -G LIM_WAKE=2 -G LIM_RETRY=1 --top kl_fv_entry_top kl_fv_entry_top.sv kl_trk_start.v kl_trk_entry.v kl_trk_flow.v kl_trk_at.v kl_trk_step.v kl_trk_fin.v kl_fv_entry.sv kl_fv_start.sv
cover: read_slang -I . -G REFETCH=0 -G LIMITS=1 -G LIM_GRANT=2 -G LIM_MEM=2 -G LIM_CORE=2 -G LIM_PIPE=2 -G LIM_DATA=1 -G LIM_WAKE=2 -G LIM_RETRY=1 --top kl_fv_entry_top kl_fv_entry_top.sv kl_trk_start.v kl_trk_entry.v kl_trk_flow.v kl_trk_at.v kl_trk_step.v kl_trk_fin.v kl_fv_entry.sv kl_fv_start.sv
prep -top kl_fv_entry_top
async2sync
flatten
opt -full
setundef -anyseq

[files]
kl_fv_entry_top.sv
../../rtl/slice/kl_trk_start.v
../../rtl/slice/kl_trk_entry.v
../../rtl/slice/kl_trk_flow.v
../../rtl/slice/kl_trk_at.v
../../rtl/slice/kl_trk_step.v
../../rtl/slice/kl_trk_fin.v
../../rtl/include/kl_params.vh
../../rtl/include/kl_msg.vh
../../rtl/include/kl_tag_defs.vh
../../rtl/include/kl_slice_defs.vh
kl_fv_entry.sv
kl_fv_start.sv
