+incdir+include
lib/kl_lib_ffs.v
lib/kl_lib_fifo.v
lib/kl_lib_ram_1r1w.v
lib/kl_lib_ram_1r1w_macro.v
lib/kl_lib_ram_masked.v
lib/kl_lib_ram_sp.v
lib/kl_lib_ram_sp_macro.v
lib/kl_lib_reset_sync.v
lib/kl_lib_rr_arb.v
lib/kl_lib_secded_dec.v
lib/kl_lib_secded_enc.v
