# Stash unit tests

STASH_TB_F := dv/unit/stash/stash.f

TEST_TARGETS += test-stash

.PHONY: test-stash vl-stash

test-stash:
	$(call sim_run,stash-split,$(STASH_TB_F),tb_kl_stash,41,+test=split)
	$(call sim_run,stash-read,$(STASH_TB_F),tb_kl_stash,42,+test=read)
	$(call sim_run,stash-mixed,$(STASH_TB_F),tb_kl_stash,43,+test=mixed)
	$(call sim_run,stash-errors,$(STASH_TB_F),tb_kl_stash,44,+test=errors)
	$(call sim_run,stash-order,$(STASH_TB_F),tb_kl_stash,45,+test=order)
	$(call sim_run,stash-backpressure,$(STASH_TB_F),tb_kl_stash,46,+test=backpressure)
	$(call sim_run,stash-stream,$(STASH_TB_F),tb_kl_stash,47,+test=stream)
	$(call sim_run,stash-reset,$(STASH_TB_F),tb_kl_stash,48,+test=reset)
	$(call sim_run,stash-long,$(STASH_TB_F),tb_kl_stash,52,+test=long)
	$(call sim_run,stash-stall,$(STASH_TB_F),tb_kl_stash,53,+test=stall)
	$(call sim_run,stash-stall-2,$(STASH_TB_F),tb_kl_stash,54,-GNUM_SLICES=2 +test=stall)
	$(call sim_run,stash-mixed-1,$(STASH_TB_F),tb_kl_stash,49,-GNUM_SLICES=1 +test=mixed)
	$(call sim_run,stash-mixed-2,$(STASH_TB_F),tb_kl_stash,50,-GNUM_SLICES=2 +test=errors)
	$(call sim_run,stash-mixed-4,$(STASH_TB_F),tb_kl_stash,51,-GNUM_SLICES=4 +test=mixed)

VL_TEST_TARGETS += vl-stash

vl-stash:
	$(call vl_run,vl-stash-mixed,$(STASH_TB_F),tb_kl_stash,43,+test=mixed)
	$(call vl_run,vl-stash-errors,$(STASH_TB_F),tb_kl_stash,44,+test=errors)
	$(call vl_run,vl-stash-stall,$(STASH_TB_F),tb_kl_stash,53,+test=stall)
