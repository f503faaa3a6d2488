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

# Data out of every slice through the fabric
FAB_DOUT_TB_F := dv/unit/fab/fab_dout.f

TEST_TARGETS += test-fab-dout

.PHONY: test-fab-dout vl-fab-dout

test-fab-dout:
	$(call sim_run,fab-dout-latency,$(FAB_DOUT_TB_F),tb_kl_fab_dout,11,+test=latency)
	$(call sim_run,fab-dout-saturate,$(FAB_DOUT_TB_F),tb_kl_fab_dout,12,+test=saturate)
	$(call sim_run,fab-dout-random,$(FAB_DOUT_TB_F),tb_kl_fab_dout,13,+test=random)
	$(call sim_run,fab-dout-mixed,$(FAB_DOUT_TB_F),tb_kl_fab_dout,14,+test=mixed)
	$(call sim_run,fab-dout-random-2x4,$(FAB_DOUT_TB_F),tb_kl_fab_dout,15,-GNUM_SLICES=2 -GNUM_CORES=4 +test=random)
	$(call sim_run,fab-dout-saturate-4x8,$(FAB_DOUT_TB_F),tb_kl_fab_dout,16,-GNUM_SLICES=4 -GNUM_CORES=8 +test=saturate)

VL_TEST_TARGETS += vl-fab-dout

vl-fab-dout:
	$(call vl_run,fab-dout-random,$(FAB_DOUT_TB_F),tb_kl_fab_dout,13,+test=random)
