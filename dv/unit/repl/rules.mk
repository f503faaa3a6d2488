# Replacement engine unit tests

REPL_TB_F := dv/unit/repl/repl.f

TEST_TARGETS += test-repl

test-repl:
	$(call sim_run,repl-w16,$(REPL_TB_F),tb_kl_repl,1,+TEST=random)
	$(call sim_run,repl-w8,$(REPL_TB_F),tb_kl_repl,2,-GNUM_WAYS=8 +TEST=random)
	$(call sim_run,repl-w16-leaders,$(REPL_TB_F),tb_kl_repl,3,-GNUM_SETS=256 +TEST=leaders)
	$(call sim_run,repl-w8-parity,$(REPL_TB_F),tb_kl_repl,4,-GNUM_WAYS=8 +TEST=parity)
	$(call sim_run,repl-w16-epoch12,$(REPL_TB_F),tb_kl_repl,5,-GEPOCH_LOG2=12 -GLOOKUPS=70000 -GMIN_EPOCHS=6 +TEST=random)
	$(call sim_run,repl-w8-epoch-low,$(REPL_TB_F),tb_kl_repl,7,-GNUM_WAYS=8 -GEPOCH_LOG2=3 +TEST=random)
	$(call sim_run,repl-w16-epoch-high,$(REPL_TB_F),tb_kl_repl,8,-GEPOCH_LOG2=20 -GLOOKUPS=150000 -GMIN_EPOCHS=1 +TEST=random)
	$(call sim_run,repl-w16-random-init,$(REPL_TB_F),tb_kl_repl,6,$(call sim_random_init,kl_repl,6) +TEST=random)
	$(call sim_run,repl-w16-reset,$(REPL_TB_F),tb_kl_repl,9,-GLOOKUPS=40000 +TEST=reset)
	$(call sim_run,repl-w8-example,$(REPL_TB_F),tb_kl_repl,10,-GNUM_WAYS=8 -GLOOKUPS=1064 -GMIN_EPOCHS=1 +TEST=example)
	$(call sim_run,repl-w16-example,$(REPL_TB_F),tb_kl_repl,11,-GLOOKUPS=1064 -GMIN_EPOCHS=1 +TEST=example)
	$(call sim_run,repl-w8-edge,$(REPL_TB_F),tb_kl_repl,12,-GNUM_WAYS=8 -GLOOKUPS=1030 -GMIN_EPOCHS=1 +TEST=edge)
	$(call sim_run,repl-w16-edge,$(REPL_TB_F),tb_kl_repl,13,-GLOOKUPS=1030 -GMIN_EPOCHS=1 +TEST=edge)

VL_TEST_TARGETS += vl-repl

vl-repl:
	$(call vl_run,vl-repl,$(REPL_TB_F),tb_kl_repl,1,+TEST=random)
	$(call vl_run,vl-repl-epoch-low,$(REPL_TB_F),tb_kl_repl,7,-GEPOCH_LOG2=3 +TEST=parity)
	$(call vl_run,vl-repl-epoch-high,$(REPL_TB_F),tb_kl_repl,3,-GNUM_WAYS=8 -GEPOCH_LOG2=20 -GLOOKUPS=150000 -GMIN_EPOCHS=1 +TEST=leaders)

# Escape points from directed and random histograms
REPL_EPOCH_TB_F := dv/unit/repl/repl_epoch.f

TEST_TARGETS += test-repl-epoch

test-repl-epoch:
	$(call sim_run,repl-epoch-w16,$(REPL_EPOCH_TB_F),tb_kl_repl_epoch,21,)
	$(call sim_run,repl-epoch-w8,$(REPL_EPOCH_TB_F),tb_kl_repl_epoch,22,-GNUM_WAYS=8)
