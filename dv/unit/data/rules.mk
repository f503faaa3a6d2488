# Data array unit tests

DATA_TB_F := dv/unit/data/data.f

TEST_TARGETS += test-data

test-data:
	$(call sim_run,data-random,$(DATA_TB_F),tb_kl_data,1,+TEST=random)
	$(call sim_run,data-order,$(DATA_TB_F),tb_kl_data,2,+TEST=order)
	$(call sim_run,data-hitstorm,$(DATA_TB_F),tb_kl_data,3,+TEST=hitstorm)
	$(call sim_run,data-ecc,$(DATA_TB_F),tb_kl_data,4,+TEST=ecc)
	$(call sim_run,data-random-init,$(DATA_TB_F),tb_kl_data,5,$(call sim_random_init,kl_data,5) +TEST=random)
