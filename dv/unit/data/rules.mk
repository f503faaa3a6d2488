# Data array unit tests

DATA_TB_F := dv/unit/data/data.f

TEST_TARGETS += test-data

test-data:
	$(call sim_run,data-random,$(DATA_TB_F),tb_kl_data,1,+TEST=random)
	$(call sim_run,data-order,$(DATA_TB_F),tb_kl_data,2,+TEST=order)
	$(call sim_run,data-hitstorm,$(DATA_TB_F),tb_kl_data,3,+TEST=hitstorm)
	$(call sim_run,data-ecc,$(DATA_TB_F),tb_kl_data,4,+TEST=ecc)
	$(call sim_run,data-random-init,$(DATA_TB_F),tb_kl_data,5,$(call sim_random_init,kl_data,5) +TEST=random)
	$(call sim_run,data-reset,$(DATA_TB_F),tb_kl_data,6,+TEST=reset)
	$(call sim_run,data-merge,$(DATA_TB_F),tb_kl_data,7,+TEST=merge)
	$(call sim_run,data-poison,$(DATA_TB_F),tb_kl_data,8,+TEST=poison)
	$(call sim_run,data-scrub,$(DATA_TB_F),tb_kl_data,9,+TEST=scrub)
	$(call sim_run,data-atomic,$(DATA_TB_F),tb_kl_data,10,+TEST=atomic)
	$(call sim_run,data-atomic-ue,$(DATA_TB_F),tb_kl_data,11,+TEST=atomic-ue)

VL_TEST_TARGETS += vl-data

vl-data:
	$(call vl_run,vl-data,$(DATA_TB_F),tb_kl_data,1,+TEST=ecc)
	$(call vl_run,vl-data-hitstorm,$(DATA_TB_F),tb_kl_data,3,+TEST=hitstorm)
	$(call vl_run,vl-data-atomic-ue,$(DATA_TB_F),tb_kl_data,11,+TEST=atomic-ue)

# Data tests with every error event tied to its read response
DATA_EVENTS_F := dv/unit/data/data_events.f

TEST_TARGETS += test-data-events

test-data-events:
	$(call sim_run,data-events-random,$(DATA_EVENTS_F),tb_kl_data,41,+TEST=random)
	$(call sim_run,data-events-ecc,$(DATA_EVENTS_F),tb_kl_data,44,+TEST=ecc)
	$(call sim_run,data-events-poison,$(DATA_EVENTS_F),tb_kl_data,48,+TEST=poison)
	$(call sim_run,data-events-atomic-ue,$(DATA_EVENTS_F),tb_kl_data,49,+TEST=atomic-ue)
