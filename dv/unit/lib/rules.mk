# Library unit tests

LIB_TB_F := dv/unit/lib/lib.f

TEST_TARGETS += test-lib-fifo

test-lib-fifo:
	$(call sim_run,lib-fifo-d5,$(LIB_TB_F),tb_kl_lib_fifo,1,+test=random)
	$(call sim_run,lib-fifo-d1,$(LIB_TB_F),tb_kl_lib_fifo,2,-GDEPTH=1 +test=random)
	$(call sim_run,lib-fifo-d8,$(LIB_TB_F),tb_kl_lib_fifo,3,-GDEPTH=8 -GWIDTH=72 +test=fill_drain)
	$(call sim_run,lib-fifo-random-init,$(LIB_TB_F),tb_kl_lib_fifo,5,$(call sim_random_init,kl_lib_fifo,5) +test=random)
	$(call sim_run_fail,lib-fifo-overflow,$(LIB_TB_F),tb_kl_lib_fifo,4,+test=overflow,push while full)

TEST_TARGETS += test-lib-arb

test-lib-arb:
	$(call sim_run,lib-arb-n5,$(LIB_TB_F),tb_kl_lib_arb,11,)
	$(call sim_run,lib-arb-n1,$(LIB_TB_F),tb_kl_lib_arb,12,-GN=1)
	$(call sim_run,lib-arb-n16,$(LIB_TB_F),tb_kl_lib_arb,13,-GN=16)
	$(call sim_run,lib-arb-n17,$(LIB_TB_F),tb_kl_lib_arb,14,-GN=17)
	$(call sim_run,lib-arb-random-init,$(LIB_TB_F),tb_kl_lib_arb,15,$(call sim_random_init,kl_lib_rr_arb,15))

TEST_TARGETS += test-lib-secded

test-lib-secded:
	$(call sim_run,lib-secded-64,$(LIB_TB_F),tb_kl_lib_secded,21,)
	$(call sim_run,lib-secded-57,$(LIB_TB_F),tb_kl_lib_secded,22,-GDATA_W=57 -GCHECK_W=7)
	$(call sim_run,lib-secded-48,$(LIB_TB_F),tb_kl_lib_secded,23,-GDATA_W=48 -GCHECK_W=7)
	$(call sim_run,lib-secded-44,$(LIB_TB_F),tb_kl_lib_secded,24,-GDATA_W=44 -GCHECK_W=7)

TEST_TARGETS += test-lib-ram

test-lib-ram:
	$(call sim_run,lib-ram-sp-flop,$(LIB_TB_F),tb_kl_lib_ram,31,-GDEPTH=64 -GWIDTH=32)
	$(call sim_run,lib-ram-sp-256x256,$(LIB_TB_F),tb_kl_lib_ram,32,-GDEPTH=512 -GWIDTH=880)
	$(call sim_run,lib-ram-sp-2048x39,$(LIB_TB_F),tb_kl_lib_ram,33,-GDEPTH=8192 -GWIDTH=576)
	$(call sim_run,lib-ram-sp-64x256,$(LIB_TB_F),tb_kl_lib_ram,34,-GDEPTH=100 -GWIDTH=100)
	$(call sim_run,lib-ram-sp-shallow,$(LIB_TB_F),tb_kl_lib_ram,35,-GDEPTH=16 -GWIDTH=300)
	$(call sim_run,lib-ram-sp-reg-flop,$(LIB_TB_F),tb_kl_lib_ram,45,-GCTRL_REG=1 -GDEPTH=64 -GWIDTH=32)
	$(call sim_run,lib-ram-sp-reg-256x256,$(LIB_TB_F),tb_kl_lib_ram,46,-GCTRL_REG=1 -GDEPTH=1024 -GWIDTH=576)
	$(call sim_run,lib-ram-sp-reg-2048x39,$(LIB_TB_F),tb_kl_lib_ram,47,-GCTRL_REG=1 -GDEPTH=8192 -GWIDTH=576)
	$(call sim_run,lib-ram-sp-reg-shallow,$(LIB_TB_F),tb_kl_lib_ram,48,-GCTRL_REG=1 -GDEPTH=16 -GWIDTH=300)
	$(call sim_run,lib-ram-1r1w-flop,$(LIB_TB_F),tb_kl_lib_ram,36,-GDUAL=1 -GDEPTH=16 -GWIDTH=64)
	$(call sim_run,lib-ram-1r1w-64x64,$(LIB_TB_F),tb_kl_lib_ram,37,-GDUAL=1 -GDEPTH=64 -GWIDTH=512)
	$(call sim_run,lib-ram-1r1w-128x64,$(LIB_TB_F),tb_kl_lib_ram,38,-GDUAL=1 -GDEPTH=256 -GWIDTH=100)
	$(call sim_run,lib-ram-1r1w-32x46,$(LIB_TB_F),tb_kl_lib_ram,39,-GDUAL=1 -GDEPTH=40 -GWIDTH=200)
	$(call sim_run_fail,lib-ram-1r1w-collide,$(LIB_TB_F),tb_kl_lib_ram,40,-GDUAL=1 +test=collide,read and write of address)
	$(call sim_run,lib-ram-masked-32x46,$(LIB_TB_F),tb_kl_lib_ram,41,-GMASKED=1 -GDEPTH=16 -GWIDTH=408)
	$(call sim_run,lib-ram-masked-64x64,$(LIB_TB_F),tb_kl_lib_ram,42,-GMASKED=1 -GDEPTH=64 -GWIDTH=928)
	$(call sim_run,lib-ram-masked-128x64,$(LIB_TB_F),tb_kl_lib_ram,43,-GMASKED=1 -GDEPTH=512 -GWIDTH=880)
	$(call sim_run_fail,lib-ram-masked-collide,$(LIB_TB_F),tb_kl_lib_ram,44,-GMASKED=1 +test=collide,read and write of address)

TEST_TARGETS += test-lib-reset-sync

test-lib-reset-sync:
	$(call sim_run,lib-reset-sync,$(LIB_TB_F),tb_kl_lib_reset_sync,51,)

# Same testbenches in Verilator, for coverage
VL_TEST_TARGETS += vl-lib

vl-lib:
	$(call vl_run,lib-fifo,$(LIB_TB_F),tb_kl_lib_fifo,1,+test=random)
	$(call vl_run,lib-arb,$(LIB_TB_F),tb_kl_lib_arb,11,)
	$(call vl_run,lib-secded,$(LIB_TB_F),tb_kl_lib_secded,21,)
	$(call vl_run,lib-ram-sp,$(LIB_TB_F),tb_kl_lib_ram,32,-GDEPTH=512 -GWIDTH=880)
	$(call vl_run,lib-ram-sp-reg,$(LIB_TB_F),tb_kl_lib_ram,46,-GCTRL_REG=1 -GDEPTH=1024 -GWIDTH=576)
	$(call vl_run,lib-ram-1r1w,$(LIB_TB_F),tb_kl_lib_ram,37,-GDUAL=1 -GDEPTH=64 -GWIDTH=512)
	$(call vl_run,lib-ram-masked,$(LIB_TB_F),tb_kl_lib_ram,43,-GMASKED=1 -GDEPTH=512 -GWIDTH=880)
	$(call vl_run,lib-reset-sync,$(LIB_TB_F),tb_kl_lib_reset_sync,51,)
