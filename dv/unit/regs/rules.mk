# Register block and slice register unit tests

REGS_TB_F := dv/unit/regs/regs.f

TEST_TARGETS += test-regs

test-regs:
	$(call sim_run,regs-random,$(REGS_TB_F),tb_kl_regs,1,+test=random)
	$(call sim_run,regs-random-s8,$(REGS_TB_F),tb_kl_regs,2,-GNUM_SLICES=8 -GNUM_WAYS=16 +test=random)
	$(call sim_run,regs-random-s1,$(REGS_TB_F),tb_kl_regs,3,-GNUM_SLICES=1 -GNUM_SETS=64 -GNUM_CORES=4 +test=random)
	$(call sim_run,regs-reset,$(REGS_TB_F),tb_kl_regs,4,+test=reset)
	$(call sim_run,regs-irq,$(REGS_TB_F),tb_kl_regs,5,+test=irq)
	$(call sim_run,regs-irq-s1,$(REGS_TB_F),tb_kl_regs,6,-GNUM_SLICES=1 +test=irq)
	$(call sim_run,regs-timeout,$(REGS_TB_F),tb_kl_regs,7,+test=timeout)
	$(call sim_run,regs-reset-mid,$(REGS_TB_F),tb_kl_regs,8,+test=reset_mid)
	$(call sim_run,regs-reset-setup,$(REGS_TB_F),tb_kl_regs,10,+test=reset_setup)
	$(call sim_run,regs-random-init,$(REGS_TB_F),tb_kl_regs,9,$(call sim_random_init,kl_regs,9) +test=random)

TEST_TARGETS += test-sregs

test-sregs:
	$(call sim_run,sregs-default,$(REGS_TB_F),tb_kl_sregs,11,)
	$(call sim_run,sregs-small,$(REGS_TB_F),tb_kl_sregs,12,-GNUM_SLICES=1 -GNUM_SETS=64 -GNUM_WAYS=8 -GNUM_CORES=4)
	$(call sim_run,sregs-mid,$(REGS_TB_F),tb_kl_sregs,13,-GNUM_SLICES=4 -GNUM_SETS=256 -GNUM_WAYS=8 -GNUM_CORES=16)
	$(call sim_run,sregs-random-init,$(REGS_TB_F),tb_kl_sregs,14,$(call sim_random_init,kl_sregs,14))

VL_TEST_TARGETS += vl-regs

vl-regs:
	$(call vl_run,regs-random,$(REGS_TB_F),tb_kl_regs,1,+test=random)
	$(call vl_run,regs-irq,$(REGS_TB_F),tb_kl_regs,5,+test=irq)
	$(call vl_run,sregs-default,$(REGS_TB_F),tb_kl_sregs,11,)
