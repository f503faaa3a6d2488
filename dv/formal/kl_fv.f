kl_fv_fifo.sv
kl_fv_rr_arb.sv
kl_fv_credit.sv
kl_fv_fab_req.sv
kl_fv_fab_up.sv
kl_fv_apb.sv
kl_fv_stash.sv
kl_fv_stash_map.sv
kl_fv_own.sv
kl_fv_dir.sv
kl_fv_fin.sv
kl_fv_evb.sv
kl_fv_trk.sv
kl_fv_pool.sv
kl_fv_chain.sv
kl_fv_wake.sv
kl_fv_trk_port.sv
kl_fv_bind.sv
kl_fv_entry.sv
kl_fv_entry_bind.sv
