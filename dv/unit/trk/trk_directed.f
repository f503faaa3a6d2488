-F trk.f
tb_kl_trk_directed.sv
