# Maintenance engine control unit tests

MNT_TB_F := dv/unit/mnt/mnt.f

TEST_TARGETS += test-mnt

test-mnt:
	$(call sim_run,mnt-rules,$(MNT_TB_F),tb_kl_mnt,1,)
	$(call sim_run,mnt-rules-s1,$(MNT_TB_F),tb_kl_mnt,2,-GNUM_SLICES=1 -GNUM_SETS=64 -GNUM_WAYS=8)
	$(call sim_run,mnt-rules-s8,$(MNT_TB_F),tb_kl_mnt,3,-GNUM_SLICES=8 -GNUM_SETS=2048 -GNUM_WAYS=16)
