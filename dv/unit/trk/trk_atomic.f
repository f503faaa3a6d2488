-F trk.f
../../formal/kl_fv_entry.sv
../../formal/kl_fv_entry_bind.sv
tb_kl_trk_atomic.sv
