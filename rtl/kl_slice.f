-F kl_lib.f
slice/kl_atom.v
slice/kl_aux_arb.v
slice/kl_axim.v
slice/kl_data.v
slice/kl_data_mrg.v
slice/kl_dout.v
slice/kl_evb.v
slice/kl_ingress.v
slice/kl_mbw.v
slice/kl_mnt_walk.v
slice/kl_pipe.v
slice/kl_pipe_hit.v
slice/kl_pipe_line.v
slice/kl_pipe_mnt.v
slice/kl_pipe_res.v
slice/kl_pipe_way.v
slice/kl_qos.v
slice/kl_repl.v
slice/kl_repl_duel.v
slice/kl_repl_epoch.v
slice/kl_repl_qual.v
slice/kl_repl_update.v
slice/kl_repl_victim.v
slice/kl_scrub.v
slice/kl_slice.v
slice/kl_snp.v
slice/kl_sregs.v
slice/kl_stq.v
slice/kl_tag.v
slice/kl_tag_bank.v
slice/kl_trk.v
slice/kl_trk_ans.v
slice/kl_trk_at.v
slice/kl_trk_buf.v
slice/kl_trk_chain.v
slice/kl_trk_entry.v
slice/kl_trk_err.v
slice/kl_trk_fin.v
slice/kl_trk_flow.v
slice/kl_trk_mgnt.v
slice/kl_trk_opnd.v
slice/kl_trk_port.v
slice/kl_trk_req.v
slice/kl_trk_stash.v
slice/kl_trk_start.v
slice/kl_trk_step.v
slice/kl_trk_table.v
