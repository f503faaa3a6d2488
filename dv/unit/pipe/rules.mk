# Ingress and pipeline unit tests

PIPE_TB_F := dv/unit/pipe/pipe.f
PIPE_BIG := -GNUM_SLICES=8 -GNUM_SETS=256 -GNUM_WAYS=16 -GNUM_CORES=16 -GSLICE_ID=6
PIPE_ONE := -GNUM_SLICES=1 -GNUM_SETS=64 -GNUM_WAYS=8 -GNUM_CORES=4 -GSLICE_ID=0
PIPE_FULL := -GNUM_SLICES=8 -GNUM_SETS=2048 -GNUM_WAYS=16 -GNUM_CORES=16 -GSLICE_ID=5

TEST_TARGETS += test-pipe

test-pipe:
	$(call sim_run,pipe-random,$(PIPE_TB_F),tb_kl_pipe,1,+test=random +seed=1)
	$(call sim_run,pipe-random-big,$(PIPE_TB_F),tb_kl_pipe,2,$(PIPE_BIG) +test=random +seed=2)
	$(call sim_run,pipe-random-one,$(PIPE_TB_F),tb_kl_pipe,3,$(PIPE_ONE) +test=random +seed=3)
	$(call sim_run,pipe-interlock,$(PIPE_TB_F),tb_kl_pipe,4,$(PIPE_BIG) +test=interlock +seed=4)
	$(call sim_run,pipe-throughput,$(PIPE_TB_F),tb_kl_pipe,5,$(PIPE_FULL) +test=throughput +seed=5)
	$(call sim_run,pipe-table,$(PIPE_TB_F),tb_kl_pipe,6,+test=table +seed=6)
	$(call sim_run,pipe-table-big,$(PIPE_TB_F),tb_kl_pipe,7,$(PIPE_BIG) +test=table +seed=7)
	$(call sim_run,pipe-chain-evb,$(PIPE_TB_F),tb_kl_pipe,8,+test=chain_evb +seed=8)
	$(call sim_run,pipe-busy-hold,$(PIPE_TB_F),tb_kl_pipe,9,+test=busy_hold +seed=9)
	$(call sim_run,pipe-replay,$(PIPE_TB_F),tb_kl_pipe,10,+test=replay +seed=10)
	$(call sim_run,pipe-bank,$(PIPE_TB_F),tb_kl_pipe,11,+test=bank +seed=11)
	$(call sim_run,pipe-rr,$(PIPE_TB_F),tb_kl_pipe,12,$(PIPE_BIG) +test=rr +seed=12)
	$(call sim_run,pipe-age,$(PIPE_TB_F),tb_kl_pipe,13,+test=age +seed=13)
	$(call sim_run,pipe-reset-mid,$(PIPE_TB_F),tb_kl_pipe,18,$(PIPE_BIG) +test=reset_mid +seed=18)
	$(call sim_run,pipe-stash,$(PIPE_TB_F),tb_kl_pipe,19,+test=stash +seed=19)
	$(call sim_run,pipe-stash-big,$(PIPE_TB_F),tb_kl_pipe,20,$(PIPE_BIG) +test=stash +seed=20)
	$(call sim_run,pipe-mnt,$(PIPE_TB_F),tb_kl_pipe,21,+test=mnt +seed=21)
	$(call sim_run,pipe-mnt-one,$(PIPE_TB_F),tb_kl_pipe,22,$(PIPE_ONE) +test=mnt +seed=22)
	$(call sim_run,pipe-aux-random,$(PIPE_TB_F),tb_kl_pipe,23,+test=aux_random +seed=23)
	$(call sim_run,pipe-aux-random-big,$(PIPE_TB_F),tb_kl_pipe,24,$(PIPE_BIG) +test=aux_random +seed=24)
	$(call sim_run,pipe-random-init-pipe,$(PIPE_TB_F),tb_kl_pipe,15,$(call sim_random_init,kl_pipe,15) +test=random +seed=15)
	$(call sim_run,pipe-random-init-ingress,$(PIPE_TB_F),tb_kl_pipe,16,$(call sim_random_init,kl_ingress,16) +test=random +seed=16)
	$(call sim_run,pipe-random-init-qos,$(PIPE_TB_F),tb_kl_pipe,17,$(call sim_random_init,kl_qos,17) +test=rr +seed=17)
	$(call vl_run,pipe-random-vl,$(PIPE_TB_F),tb_kl_pipe,14,+test=random +seed=14)
