[tasks]
d1 depth1
d2 depth2
d3 depth3
d5 depth5
d8 depth8

[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
depth1: read_slang -G WIDTH=2 -G DEPTH=1 --top kl_lib_fifo kl_lib_fifo.v kl_fv_fifo.sv kl_fv_fifo_env.sv fifo_bind.sv
depth2: read_slang -G WIDTH=2 -G DEPTH=2 --top kl_lib_fifo kl_lib_fifo.v kl_fv_fifo.sv kl_fv_fifo_env.sv fifo_bind.sv
depth3: read_slang -G WIDTH=2 -G DEPTH=3 --top kl_lib_fifo kl_lib_fifo.v kl_fv_fifo.sv kl_fv_fifo_env.sv fifo_bind.sv
depth5: read_slang -G WIDTH=2 -G DEPTH=5 --top kl_lib_fifo kl_lib_fifo.v kl_fv_fifo.sv kl_fv_fifo_env.sv fifo_bind.sv
depth8: read_slang -G WIDTH=2 -G DEPTH=8 --top kl_lib_fifo kl_lib_fifo.v kl_fv_fifo.sv kl_fv_fifo_env.sv fifo_bind.sv
prep -top kl_lib_fifo
async2sync

[files]
../../rtl/lib/kl_lib_fifo.v
kl_fv_fifo.sv
kl_fv_fifo_env.sv
fifo_bind.sv
