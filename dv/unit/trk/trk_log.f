-F trk.f
tb_kl_snp_log.sv
