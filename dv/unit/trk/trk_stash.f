-F trk.f
tb_kl_trk_stash.sv
