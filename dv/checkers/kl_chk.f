kl_chk_limits_pkg.sv
kl_chk_atom.sv
kl_chk_atom_ref.sv
kl_chk_axim.sv
kl_chk_data.sv
kl_chk_dout.sv
kl_chk_fab.sv
kl_chk_ingress.sv
kl_chk_lib_bind.sv
kl_chk_lib_fifo.sv
kl_chk_lib_ram_1r1w.sv
kl_chk_lib_ram_masked.sv
kl_chk_lib_ram_sp.sv
kl_chk_lib_rr_arb.sv
kl_chk_mbw.sv
kl_chk_mnt.sv
kl_chk_pipe.sv
kl_chk_qos.sv
kl_chk_repl.sv
kl_chk_snp.sv
kl_chk_stash.sv
kl_chk_stq.sv
kl_chk_tag.sv
kl_chk_trk.sv
kl_chk_trk_stash.sv
kl_mon_slice.sv
