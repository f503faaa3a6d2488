+incdir+include
lib/kl_lib_ffs.v
lib/kl_lib_fifo.v
lib/kl_lib_reset_sync.v
lib/kl_lib_rr_arb.v
