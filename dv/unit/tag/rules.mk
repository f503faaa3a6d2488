# Tag array unit tests

TAG_TB_F := dv/unit/tag/tag.f

# The layout size and the default build
TAG_LAYOUT := -GNUM_SLICES=8 -GNUM_SETS=256 -GNUM_WAYS=16 -GNUM_CORES=16
TAG_DEFAULT := -GNUM_SLICES=8 -GNUM_SETS=2048 -GNUM_WAYS=16 -GNUM_CORES=16

TEST_TARGETS += test-tag

test-tag:
	$(call sim_run,tag-init,$(TAG_TB_F),tb_kl_tag,1,+TEST=init)
	$(call sim_run,tag-random-w16,$(TAG_TB_F),tb_kl_tag,2,+TEST=random)
	$(call sim_run,tag-random-w8,$(TAG_TB_F),tb_kl_tag,3,-GNUM_WAYS=8 -GNUM_SETS=128 -GNUM_CORES=16 +TEST=random)
	$(call sim_run,tag-bank,$(TAG_TB_F),tb_kl_tag,4,+TEST=bank)
	$(call sim_run,tag-bank-w8,$(TAG_TB_F),tb_kl_tag,5,-GNUM_WAYS=8 -GNUM_CORES=8 +TEST=bank)
	$(call sim_run,tag-ecc,$(TAG_TB_F),tb_kl_tag,6,+TEST=ecc)
	$(call sim_run,tag-random-init,$(TAG_TB_F),tb_kl_tag,7,$(call sim_random_init,kl_tag,7) +TEST=random)
	$(call sim_run,tag-reset,$(TAG_TB_F),tb_kl_tag,8,+TEST=reset)
	$(call sim_run,tag-random-layout,$(TAG_TB_F),tb_kl_tag,9,$(TAG_LAYOUT) +TEST=random)
	$(call sim_run,tag-ecc-layout,$(TAG_TB_F),tb_kl_tag,10,$(TAG_LAYOUT) +TEST=ecc)
	$(call sim_run,tag-bank-layout,$(TAG_TB_F),tb_kl_tag,11,$(TAG_LAYOUT) +TEST=bank)
	$(call sim_run,tag-random-default,$(TAG_TB_F),tb_kl_tag,12,$(TAG_DEFAULT) +TEST=random)
	$(call sim_run,tag-ecc-s2,$(TAG_TB_F),tb_kl_tag,13,-GNUM_SLICES=2 -GNUM_SETS=128 -GNUM_CORES=8 +TEST=ecc)
	$(call sim_run_fail,tag-stray-read,$(TAG_TB_F),tb_kl_tag,14,+TEST=stray_read,P1 read is not the lookup admitted)

VL_TEST_TARGETS += vl-tag

vl-tag:
	$(call vl_run,vl-tag,$(TAG_TB_F),tb_kl_tag,2,+TEST=ecc)

# Tag tests under a progress watchdog, which ends a stalled run
TAG_WATCHDOG_F := dv/unit/tag/tag_watchdog.f

TEST_TARGETS += test-tag-watchdog

test-tag-watchdog:
	$(call sim_run,tag-watchdog-init,$(TAG_WATCHDOG_F),tb_kl_tag,41,+TEST=init)
	$(call sim_run,tag-watchdog-random,$(TAG_WATCHDOG_F),tb_kl_tag,42,+TEST=random)
	$(call sim_run,tag-watchdog-bank,$(TAG_WATCHDOG_F),tb_kl_tag,43,+TEST=bank)
