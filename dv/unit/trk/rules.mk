# Tracker and snoop engine unit tests

TRK_TB_F := dv/unit/trk/trk.f

TEST_TARGETS += test-trk

.PHONY: test-trk

test-trk:
	$(call sim_run,trk-random,$(TRK_TB_F),tb_kl_trk,31,+test=random)
	$(call sim_run,trk-chain,$(TRK_TB_F),tb_kl_trk,32,+test=chain)
	$(call sim_run,trk-pools,$(TRK_TB_F),tb_kl_trk,33,+test=pools)
	$(call sim_run,trk-noway,$(TRK_TB_F),tb_kl_trk,34,+test=noway)
	$(call sim_run,trk-sink,$(TRK_TB_F),tb_kl_trk,35,+test=sink)
	$(call sim_run,trk-bound,$(TRK_TB_F),tb_kl_trk,36,+test=bound)
	$(call sim_run,trk-proto,$(TRK_TB_F),tb_kl_trk,37,+test=proto)
	$(call sim_run,trk-reset,$(TRK_TB_F),tb_kl_trk,38,+test=reset)

VL_TEST_TARGETS += vl-trk

.PHONY: vl-trk

vl-trk:
	$(call vl_run,vl-trk-random,$(TRK_TB_F),tb_kl_trk,31,+test=random)
	$(call vl_run,vl-trk-noway,$(TRK_TB_F),tb_kl_trk,34,+test=noway)
	$(call vl_run,vl-trk-bound,$(TRK_TB_F),tb_kl_trk,36,+test=bound)
	$(call vl_run,vl-trk-proto,$(TRK_TB_F),tb_kl_trk,37,+test=proto)

# Stray responses against the error log format of the interface
TRK_LOG_F := dv/unit/trk/trk_log.f

TEST_TARGETS += test-trk-error-log

.PHONY: test-trk-error-log

test-trk-error-log:
	$(call sim_run,trk-error-log,$(TRK_LOG_F),tb_kl_trk,41,+test=proto)

# Directed flows: device line operations, a waiting set and way operation and
# maintenance line operations
TRK_DIR_F := dv/unit/trk/trk_directed.f

TEST_TARGETS += test-trk-stash test-trk-sw-wait test-trk-mnt test-trk-probe-offer

.PHONY: test-trk-stash test-trk-sw-wait test-trk-mnt test-trk-probe-offer

test-trk-stash:
	$(call sim_run,trk-stash,$(TRK_DIR_F),tb_kl_trk_directed,42,+test=stash)

test-trk-sw-wait:
	$(call sim_run,trk-sw-wait,$(TRK_DIR_F),tb_kl_trk_directed,43,+test=sw_wait)

test-trk-mnt:
	$(call sim_run,trk-mnt,$(TRK_DIR_F),tb_kl_trk_directed,44,+test=mnt)

test-trk-probe-offer:
	$(call sim_run,trk-probe-offer,$(TRK_DIR_F),tb_kl_trk_directed,45,+test=probe_offer)

# Atomic flows: lookup outcomes, operand timing, errors and the refetch
TRK_AT_F := dv/unit/trk/trk_atomic.f

TEST_TARGETS += test-trk-atomic

.PHONY: test-trk-atomic

test-trk-atomic:
	$(call sim_run,trk-atomic,$(TRK_AT_F),tb_kl_trk_atomic,46,)
