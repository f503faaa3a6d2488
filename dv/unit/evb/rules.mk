# Eviction buffer and memory master unit tests

EVB_TB_F := dv/unit/evb/evb.f

TEST_TARGETS += test-evb

.PHONY: test-evb vl-evb

test-evb:
	$(call sim_run,evb-random,$(EVB_TB_F),tb_kl_evb,1,+test=random)
	$(call sim_run,evb-stream,$(EVB_TB_F),tb_kl_evb,2,+test=stream)
	$(call sim_run,evb-random-1s,$(EVB_TB_F),tb_kl_evb,3,-GNUM_SLICES=1 -GNUM_SETS=64 +test=random)

# Same testbench in Verilator, for coverage
VL_TEST_TARGETS += vl-evb

vl-evb:
	$(call vl_run,evb-random,$(EVB_TB_F),tb_kl_evb,1,+test=random)
