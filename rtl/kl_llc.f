-F kl_slice.f
top/kl_fab.v
top/kl_fab_credit.v
top/kl_fab_ddat.v
top/kl_fab_down.v
top/kl_fab_req.v
top/kl_fab_udat.v
top/kl_fab_ursp.v
top/kl_hash.v
top/kl_llc.v
top/kl_mnt.v
top/kl_regs.v
top/kl_stash.v
top/kl_stash_issue.v
top/kl_stash_rd.v
top/kl_stash_wr.v
