# Fabric unit tests

FAB_TB_F := dv/unit/fab/fab.f

TEST_TARGETS += test-fab

.PHONY: test-fab vl-fab

test-fab:
	$(call sim_run,fab-random-8x16,$(FAB_TB_F),tb_kl_fab,1,+test=random)
	$(call sim_run,fab-saturate-8x16,$(FAB_TB_F),tb_kl_fab,2,+test=saturate)
	$(call sim_run,fab-random-1x4,$(FAB_TB_F),tb_kl_fab,3,-GNUM_SLICES=1 -GNUM_CORES=4 +test=random)
	$(call sim_run,fab-random-2x8,$(FAB_TB_F),tb_kl_fab,4,-GNUM_SLICES=2 -GNUM_CORES=8 +test=random)
	$(call sim_run,fab-random-4x16,$(FAB_TB_F),tb_kl_fab,5,-GNUM_SLICES=4 -GNUM_CORES=16 +test=random)
	$(call sim_run,fab-saturate-4x8,$(FAB_TB_F),tb_kl_fab,6,-GNUM_SLICES=4 -GNUM_CORES=8 +test=saturate)

# Same testbench in Verilator, for coverage
VL_TEST_TARGETS += vl-fab

vl-fab:
	$(call vl_run,fab-random,$(FAB_TB_F),tb_kl_fab,1,+test=random)
