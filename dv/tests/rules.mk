# Top-level tests of kl_llc

TB_LIST := dv/tb/kl_tb.f

# Build size: slices, sets, ways, cores
tb_size = -GNUM_SLICES=$(1) -GNUM_SETS=$(2) -GNUM_WAYS=$(3) -GNUM_CORES=$(4)

# Each entry is target:test:slices:sets:ways:cores:seed
TB_TESTS := \
  tb-smoke:smoke:1:64:8:4:1 \
  tb-smoke-s8:smoke:8:64:16:16:2 \
  tb-smoke-default:smoke:8:2048:16:16:4 \
  tb-hit-latency:hit_latency:2:64:8:4:1 \
  tb-hit-latency-s8:hit_latency:8:256:16:16:3 \
  tb-random:random:4:128:8:16:11 \
  tb-random-s8:random:8:64:16:16:12 \
  tb-random-s1:random:1:64:16:8:13 \
  tb-backpressure:backpressure:2:128:16:8:21 \
  tb-min-credits:min_credits:2:64:8:8:22 \
  tb-mem-error:mem_error:4:64:8:16:31 \
  tb-mem-error-s8:mem_error:8:64:16:16:32 \
  tb-dirty-victims:dirty_victims:2:64:8:8:41 \
  tb-reset-mid:reset_mid:2:64:8:4:51 \
  tb-narrow-random:narrow_random:2:64:8:8:61 \
  tb-narrow-mask:narrow_mask:1:64:8:4:1 \
  tb-same-set-race:same_set_race:2:64:8:4:1 \
  tb-upgrade-race:upgrade_race:2:64:8:4:1 \
  tb-backinv-upgrade:backinv_upgrade:1:64:8:4:1 \
  tb-fill-error:fill_error:2:64:8:4:1 \
  tb-mask-shrink:mask_shrink:2:64:16:4:1 \
  tb-apb:apb:4:256:8:8:1 \
  tb-apb-s8:apb:8:256:16:16:1 \
  tb-apb-reset:apb_reset:2:256:8:4:1 \
  tb-hit-bandwidth:hit_bandwidth:8:256:16:16:1 \
  tb-hit-isolation:hit_isolation:8:256:16:16:1 \
  tb-miss-throughput:miss_throughput:8:256:16:16:1 \
  tb-evict-throughput:evict_throughput:8:64:16:16:1 \
  tb-loop-trace:loop_trace:1:256:16:4:1 \
  tb-cex-chain-after-evict:chain_after_evict:1:64:8:4:1 \
  tb-cex-two-chains:two_chains:1:64:8:4:1 \
  tb-cex-victim-while-waiting:victim_while_waiting:1:64:8:4:1 \
  tb-cex-evict-then-read:evict_then_read:1:64:8:4:1 \
  tb-cex-chain-window:chain_window:1:64:8:4:1 \
  tb-cex-evb-window:evb_window:1:64:8:4:1 \
  tb-cex-noway-window:noway_window:1:64:8:4:1 \
  tb-cex-finish-window:finish_window:1:64:8:4:1 \
  tb-ded-dirty-victim:ded_dirty_victim:1:64:8:4:1 \
  tb-ded-hit:ded_hit:1:64:8:4:1 \
  tb-stash-slice:stash_slice:1:64:8:4:1 \
  tb-stash-slice-s2:stash_slice:2:64:8:4:2 \
  tb-stash-stream:stash_stream:8:256:16:16:1 \
  tb-mnt-smoke:mnt_smoke:1:64:8:4:1 \
  tb-mnt-smoke-s4:mnt_smoke:4:64:8:8:2 \
  tb-scrub-smoke:scrub_smoke:1:64:8:4:1 \
  tb-mnt-traffic:mnt_traffic:2:64:8:8:5 \
  tb-mnt-flush-slice:mnt_flush_slice:1:256:16:16:1 \
  tb-miss-fwd-victim:miss_fwd_victim:1:64:8:4:1 \
  tb-miss-retire-gap:miss_retire_gap:1:64:8:4:1 \
  tb-miss-backinv-retire:miss_backinv_retire:1:64:8:4:1 \
  tb-miss-pool-full:miss_pool_full:1:64:8:4:1 \
  tb-miss-fwd-bound:miss_fwd_bound:2:64:8:4:1 \
  tb-miss-fwd-gap:miss_fwd_gap:2:64:8:4:1 \
  tb-miss-fwd-saturated:miss_fwd_saturated:2:128:16:16:1 \
  tb-fill-beat-error:fill_beat_error:1:64:8:4:1 \
  tb-fill-beat-error-s2:fill_beat_error:2:64:8:4:2 \
  tb-fill-beat-error-seed3:fill_beat_error:1:64:8:4:3 \
  tb-fill-bank-busy:fill_bank_busy:1:64:8:4:1 \
  tb-fill-bank-busy-s2:fill_bank_busy:2:64:8:4:2 \
  tb-fill-fwd-refused:fill_fwd_refused:1:64:8:4:1 \
  tb-fill-fwd-refused-s2:fill_fwd_refused:2:64:8:4:2 \
  tb-dir-states:dir_states:1:64:8:4:1 \
  tb-errlog-kinds:errlog_kinds:2:64:8:4:1 \
  tb-proto-slice-id:proto_slice_id:2:64:8:4:1 \
  tb-quota-classes:quota_classes:1:64:8:4:1 \
  tb-epoch-leader:epoch_leader:1:64:8:4:1

tb_field = $(word $(2),$(subst :, ,$(1)))
# Give the trace recipe by its full path, so a build folder anywhere finds it
TB_RECIPE := +RECIPE=$(ROOT)/dv/tests/cases/nested_loop.recipe
tb_args = $(call tb_size,$(call tb_field,$(1),3),$(call tb_field,$(1),4),$(call tb_field,$(1),5),$(call tb_field,$(1),6)) +TEST=$(call tb_field,$(1),2) $(TB_RECIPE)

TB_TARGETS := $(foreach t,$(TB_TESTS),$(call tb_field,$(t),1))
VL_TB_TARGETS := $(addprefix vl-,$(TB_TARGETS))

$(foreach t,$(TB_TESTS),$(eval $(call tb_field,$(t),1): ; \
  $$(call sim_run,$(call tb_field,$(t),1),$(TB_LIST),kl_tb,$(call tb_field,$(t),7),$(call tb_args,$(t)))))

$(foreach t,$(TB_TESTS),$(eval vl-$(call tb_field,$(t),1): ; \
  $$(call vl_run,vl-$(call tb_field,$(t),1),$(TB_LIST),kl_tb,$(call tb_field,$(t),7),$(call tb_args,$(t)))))

# Random start state of the block's flops, as target:slices:sets:ways:cores:seed
RAND_INIT_TESTS := \
  tb-rand-init:2:64:8:8:71 \
  tb-rand-init-s1:1:64:16:4:2 \
  tb-rand-init-s4:4:128:8:16:3 \
  tb-rand-init-s8:8:64:16:16:4

RAND_INIT_TARGETS := $(foreach t,$(RAND_INIT_TESTS),$(call tb_field,$(t),1))

$(foreach t,$(RAND_INIT_TESTS),$(eval $(call tb_field,$(t),1): ; \
  $$(call sim_run,$(call tb_field,$(t),1),$(TB_LIST),kl_tb,$(call tb_field,$(t),6),$(call tb_size,$(call tb_field,$(t),2),$(call tb_field,$(t),3),$(call tb_field,$(t),4),$(call tb_field,$(t),5)) +TEST=random $(call sim_random_init,kl_llc,$(call tb_field,$(t),6)))))

# Short random run at the default build
DEFAULT_RANDOM_ARGS := $(call tb_size,8,2048,16,16) +TEST=random +CYCLES=4000

tb-random-default:
	$(call sim_run,$@,$(TB_LIST),kl_tb,14,$(DEFAULT_RANDOM_ARGS))

vl-tb-random-default:
	$(call vl_run,$@,$(TB_LIST),kl_tb,14,$(DEFAULT_RANDOM_ARGS))

# Plain loop of far lines, at the size of tb-loop-trace and from its own recipe
LOOP_PLAIN_ARGS := $(call tb_size,1,256,16,4) +TEST=loop_plain \
  +RECIPE=$(ROOT)/dv/tests/cases/plain_loop_256x16.recipe

tb-loop-plain:
	$(call sim_run,$@,$(TB_LIST),kl_tb,1,$(LOOP_PLAIN_ARGS))

vl-tb-loop-plain:
	$(call vl_run,$@,$(TB_LIST),kl_tb,1,$(LOOP_PLAIN_ARGS))

# The same loop after a stream of twice the slice capacity
LOOP_AFTER_STREAM_ARGS := $(call tb_size,1,256,16,4) +TEST=loop_after_stream \
  +RECIPE=$(ROOT)/dv/tests/cases/after_stream_256x16.recipe

tb-loop-after-stream:
	$(call sim_run,$@,$(TB_LIST),kl_tb,1,$(LOOP_AFTER_STREAM_ARGS))

vl-tb-loop-after-stream:
	$(call vl_run,$@,$(TB_LIST),kl_tb,1,$(LOOP_AFTER_STREAM_ARGS))

TB_TARGETS += $(RAND_INIT_TARGETS) tb-random-default tb-loop-plain tb-loop-after-stream
VL_TB_TARGETS += vl-tb-random-default vl-tb-loop-plain vl-tb-loop-after-stream
TEST_TARGETS += $(TB_TARGETS)

# The same tests in Verilator, for coverage
.PHONY: tb-vl $(VL_TB_TARGETS) $(RAND_INIT_TARGETS) tb-random-default tb-loop-plain \
  tb-loop-after-stream
tb-vl: $(VL_TB_TARGETS)

# Below the requirements' one miss every two cycles per slice: 61 general
# trackers over a miss lifetime of about 148 cycles carry about 0.41, and the
# 129-cycle memory round trip alone holds 64 trackers below 0.5
KNOWN_FAIL_TARGETS += tb-miss-throughput

# Stash port tests through the device agent, as
# target:test:slices:sets:ways:cores:seed
STASH_TB_TESTS := \
  tb-stash-flag:stash_flag:2:64:8:4:101 \
  tb-stash-partial:stash_partial:2:64:8:4:102 \
  tb-stash-poison:stash_poison:1:64:8:4:103 \
  tb-stash-merge-fail:stash_merge_fail:2:64:8:4:104 \
  tb-stash-read-fail:stash_read_fail:1:64:8:4:119 \
  tb-stash-bad-burst:stash_bad_burst:2:64:8:4:105 \
  tb-stash-noalloc:stash_noalloc:2:64:8:4:106 \
  tb-stash-one-way:stash_one_way:1:64:16:4:107 \
  tb-stash-race:stash_race:2:64:8:4:108 \
  tb-stash-backpressure:stash_backpressure:2:64:8:8:109 \
  tb-stash-reset:stash_reset:2:64:8:4:110 \
  tb-stash-mem-error:stash_mem_error:4:64:8:16:116 \
  tb-stash-mem-error-s2:stash_mem_error:2:128:16:8:121 \
  tb-device-write-error:device_write_error:1:64:8:4:119 \
  tb-device-write-error-s2:device_write_error:2:64:16:8:120 \
  tb-stash-random-s1:stash_random:1:64:8:4:111 \
  tb-stash-random-s2:stash_random:2:128:16:8:112 \
  tb-stash-random-s4:stash_random:4:64:8:16:113 \
  tb-stash-random-s8:stash_random:8:64:16:16:114 \
  tb-stash-throughput:stash_throughput:8:256:16:16:115 \
  tb-stash-hol:stash_hol:2:64:8:4:117 \
  tb-stash-hol-s4:stash_hol:4:64:8:8:118

STASH_TB_TARGETS := $(foreach t,$(STASH_TB_TESTS),$(call tb_field,$(t),1))

$(foreach t,$(STASH_TB_TESTS),$(eval $(call tb_field,$(t),1): ; \
  $$(call sim_run,$(call tb_field,$(t),1),$(TB_LIST),kl_tb,$(call tb_field,$(t),7),$(call tb_args,$(t)))))

$(foreach t,$(STASH_TB_TESTS),$(eval vl-$(call tb_field,$(t),1): ; \
  $$(call vl_run,vl-$(call tb_field,$(t),1),$(TB_LIST),kl_tb,$(call tb_field,$(t),7),$(call tb_args,$(t)))))

VL_TB_TARGETS += $(addprefix vl-,$(STASH_TB_TARGETS))
tb-vl: $(addprefix vl-,$(STASH_TB_TARGETS))

.PHONY: tb-stash $(STASH_TB_TARGETS) $(addprefix vl-,$(STASH_TB_TARGETS))
tb-stash: $(STASH_TB_TARGETS)

TEST_TARGETS += $(STASH_TB_TARGETS)

# Maintenance, scrub and error-log tests, as target:test:slices:sets:ways:cores:seed
MNT_TESTS := \
  tb-errlog-resp:errlog_resp:1:64:8:4:1 \
  tb-mnt-regs:mnt_regs:2:64:8:4:1 \
  tb-mnt-sw-owned:mnt_sw_owned:1:64:8:4:1 \
  tb-mnt-range-inflight:mnt_range_inflight:1:64:8:4:1 \
  tb-mnt-clean-m:mnt_clean_m:1:64:8:4:1 \
  tb-mnt-inv-dirty:mnt_inv_dirty:1:64:8:4:1 \
  tb-mnt-inv-all:mnt_inv_all:1:64:8:4:1 \
  tb-mnt-all-random:mnt_all_random:2:64:8:8:5 \
  tb-mnt-all-random-c4:mnt_all_random:2:64:8:4:5 \
  tb-mnt-done-wait:mnt_done_wait:1:64:8:4:1 \
  tb-mnt-evb-victim:mnt_evb_victim:1:64:8:4:1 \
  tb-mnt-late-victim:mnt_late_victim:1:64:8:4:1 \
  tb-mnt-late-victim-s2:mnt_late_victim:2:64:8:4:2 \
  tb-mnt-done-bound:mnt_done_bound:1:64:8:4:1 \
  tb-mnt-reset:mnt_reset:2:64:8:4:1 \
  tb-mnt-ded-flush:mnt_ded_flush:1:64:8:4:1 \
  tb-scrub-ecc:scrub_ecc:1:64:8:4:1 \
  tb-scrub-owned:scrub_owned:1:64:8:4:1 \
  tb-scrub-tag:scrub_tag:1:64:8:4:1 \
  tb-tag-lookup:tag_lookup:1:64:8:4:1 \
  tb-mnt-flush-cycles:mnt_flush_cycles:1:256:16:16:1 \
  tb-mnt-flush-scrub:mnt_flush_scrub:1:64:8:4:1 \
  tb-clean-write-error:clean_write_error:1:64:8:4:1 \
  tb-clean-write-error-s4:clean_write_error:4:64:16:8:2 \
  tb-mnt-mem-error:mnt_mem_error:2:64:8:8:33 \
  tb-mnt-mem-error-s8:mnt_mem_error:8:64:16:16:34

MNT_TARGETS := $(foreach t,$(MNT_TESTS),$(call tb_field,$(t),1))

$(foreach t,$(MNT_TESTS),$(eval $(call tb_field,$(t),1): ; \
  $$(call sim_run,$(call tb_field,$(t),1),$(TB_LIST),kl_tb,$(call tb_field,$(t),7),$(call tb_args,$(t)))))

$(foreach t,$(MNT_TESTS),$(eval vl-$(call tb_field,$(t),1): ; \
  $$(call vl_run,vl-$(call tb_field,$(t),1),$(TB_LIST),kl_tb,$(call tb_field,$(t),7),$(call tb_args,$(t)))))

.PHONY: tb-mnt $(MNT_TARGETS) $(addprefix vl-,$(MNT_TARGETS))
tb-mnt: $(MNT_TARGETS)

TEST_TARGETS += $(MNT_TARGETS)

# Mixed stress runs of core, device, maintenance, scrub and register traffic,
# and directed corner tests, as target:test:slices:sets:ways:cores:seed and
# the cycles of a stress run
STRESS_TESTS := \
  tb-stress-s1:stress:1:64:8:4:101:20000 \
  tb-stress-s2:stress:2:128:16:8:102:12000 \
  tb-stress-s4:stress:4:256:8:16:103:15000 \
  tb-stress-s8:stress:8:64:16:16:104:10000 \
  tb-stress-s8-chain:stress:8:64:16:16:103:20000 \
  tb-stress-s4-chain:stress:4:256:8:16:112:20000 \
  tb-stress-s1-victim:stress:1:64:8:4:117:20000 \
  tb-stress-reset:stress_reset:1:64:8:4:1:20000 \
  tb-epoch-fill:epoch_fill:1:64:8:4:1 \
  tb-evb-device:evb_device:2:64:8:4:1 \
  tb-mnt-range-chained:mnt_range_chained:1:64:8:4:1 \
  tb-victim-chain:victim_chain:1:64:8:4:1

STRESS_TARGETS := $(foreach t,$(STRESS_TESTS),$(call tb_field,$(t),1))
stress_args = $(call tb_args,$(1)) $(if $(call tb_field,$(1),8),+CYCLES=$(call tb_field,$(1),8))

$(foreach t,$(STRESS_TESTS),$(eval $(call tb_field,$(t),1): ; \
  $$(call sim_run,$(call tb_field,$(t),1),$(TB_LIST),kl_tb,$(call tb_field,$(t),7),$(call stress_args,$(t)))))

$(foreach t,$(STRESS_TESTS),$(eval vl-$(call tb_field,$(t),1): ; \
  $$(call vl_run,vl-$(call tb_field,$(t),1),$(TB_LIST),kl_tb,$(call tb_field,$(t),7),$(call stress_args,$(t)))))

.PHONY: tb-stress $(STRESS_TARGETS) $(addprefix vl-,$(STRESS_TARGETS))
tb-stress: $(STRESS_TARGETS)

VL_TB_TARGETS += $(addprefix vl-,$(STRESS_TARGETS))
TEST_TARGETS += $(STRESS_TARGETS)

# Far atomic tests, as target:test:slices:sets:ways:cores:seed
AT_TESTS := \
  tb-at-ops:at_ops:1:64:8:4:201 \
  tb-at-lookup:at_lookup:1:64:8:4:202 \
  tb-at-latency:at_latency:2:64:8:4:203 \
  tb-at-hotline:at_hotline:1:64:16:16:204 \
  tb-at-hotline-s2:at_hotline:2:64:8:16:205 \
  tb-at-hotline-s4:at_hotline:4:128:8:16:206 \
  tb-at-hotline-s8:at_hotline:8:64:16:16:207 \
  tb-at-proto-error:at_proto_error:1:64:8:4:208 \
  tb-at-ded-target:at_ded_target:1:64:8:4:209 \
  tb-at-ded-other:at_ded_other:1:64:8:4:210 \
  tb-at-ded-clean:at_ded_clean:1:64:8:4:211 \
  tb-stash-ded-clean:stash_ded_clean:1:64:8:4:212 \
  tb-at-fill-error-late:at_fill_error_late:1:64:8:4:213 \
  tb-at-stray:at_stray:1:64:8:4:214 \
  tb-at-race:at_race:1:64:8:4:215 \
  tb-at-stash:at_stash:2:64:8:4:216 \
  tb-at-quota:at_quota:1:64:8:4:217 \
  tb-at-reset:at_reset:1:64:8:4:218

AT_TARGETS := $(foreach t,$(AT_TESTS),$(call tb_field,$(t),1))

$(foreach t,$(AT_TESTS),$(eval $(call tb_field,$(t),1): ; \
  $$(call sim_run,$(call tb_field,$(t),1),$(TB_LIST),kl_tb,$(call tb_field,$(t),7),$(call tb_args,$(t)))))

$(foreach t,$(AT_TESTS),$(eval vl-$(call tb_field,$(t),1): ; \
  $$(call vl_run,vl-$(call tb_field,$(t),1),$(TB_LIST),kl_tb,$(call tb_field,$(t),7),$(call tb_args,$(t)))))

.PHONY: tb-at $(AT_TARGETS) $(addprefix vl-,$(AT_TARGETS))
tb-at: $(AT_TARGETS)

VL_TB_TARGETS += $(addprefix vl-,$(AT_TARGETS))
tb-vl: $(addprefix vl-,$(AT_TARGETS))
TEST_TARGETS += $(AT_TARGETS)

# Refetch tests of atomics and partial stash writes, as target:test:slices:sets:ways:cores:seed
AT_REFETCH_TESTS := \
  tb-cex-at-refetch-own-way:at_refetch_own_way:1:64:8:4:221 \
  tb-cex-stash-refetch-own-way:stash_refetch_own_way:1:64:8:4:222 \
  tb-at-ded-stuck:at_ded_stuck:1:64:8:4:223 \
  tb-stash-ded-stuck:stash_ded_stuck:1:64:8:4:224

AT_REFETCH_TARGETS := $(foreach t,$(AT_REFETCH_TESTS),$(call tb_field,$(t),1))

$(foreach t,$(AT_REFETCH_TESTS),$(eval $(call tb_field,$(t),1): ; \
  $$(call sim_run,$(call tb_field,$(t),1),$(TB_LIST),kl_tb,$(call tb_field,$(t),7),$(call tb_args,$(t)))))

$(foreach t,$(AT_REFETCH_TESTS),$(eval vl-$(call tb_field,$(t),1): ; \
  $$(call vl_run,vl-$(call tb_field,$(t),1),$(TB_LIST),kl_tb,$(call tb_field,$(t),7),$(call tb_args,$(t)))))

.PHONY: $(AT_REFETCH_TARGETS) $(addprefix vl-,$(AT_REFETCH_TARGETS))
tb-at: $(AT_REFETCH_TARGETS)

VL_TB_TARGETS += $(addprefix vl-,$(AT_REFETCH_TARGETS))
tb-vl: $(addprefix vl-,$(AT_REFETCH_TARGETS))
TEST_TARGETS += $(AT_REFETCH_TARGETS)

# Far atomic corners with no other directed test
AT_GAP_TESTS := \
  tb-cex-at-error-before-operand:at_error_before_operand:1:64:8:4:231 \
  tb-at-data-twice:at_data_twice:1:64:8:4:232 \
  tb-at-data-beat1:at_data_beat1:1:64:8:4:233 \
  tb-at-counters:at_counters:2:64:8:4:234

AT_GAP_TARGETS := $(foreach t,$(AT_GAP_TESTS),$(call tb_field,$(t),1))

$(foreach t,$(AT_GAP_TESTS),$(eval $(call tb_field,$(t),1): ; \
  $$(call sim_run,$(call tb_field,$(t),1),$(TB_LIST),kl_tb,$(call tb_field,$(t),7),$(call tb_args,$(t)))))

$(foreach t,$(AT_GAP_TESTS),$(eval vl-$(call tb_field,$(t),1): ; \
  $$(call vl_run,vl-$(call tb_field,$(t),1),$(TB_LIST),kl_tb,$(call tb_field,$(t),7),$(call tb_args,$(t)))))

.PHONY: $(AT_GAP_TARGETS) $(addprefix vl-,$(AT_GAP_TARGETS))
tb-at: $(AT_GAP_TARGETS)

VL_TB_TARGETS += $(addprefix vl-,$(AT_GAP_TARGETS))
tb-vl: $(addprefix vl-,$(AT_GAP_TARGETS))
TEST_TARGETS += $(AT_GAP_TARGETS)

# Atomics meeting back-invalidation, maintenance, scrub, a shrinking mask
# and device traffic on their line, each order asserted
AT_MEET_TESTS := \
  tb-at-backinv:at_backinv:1:64:8:4:241 \
  tb-at-flush:at_flush:1:64:8:4:242 \
  tb-at-scrub:at_scrub:1:64:8:4:243 \
  tb-at-mask-keep:at_mask_keep:1:64:8:4:244 \
  tb-at-stash-order:at_stash_order:1:64:8:4:245 \
  tb-at-own-store:at_own_store:1:64:8:4:246

AT_MEET_TARGETS := $(foreach t,$(AT_MEET_TESTS),$(call tb_field,$(t),1))

$(foreach t,$(AT_MEET_TESTS),$(eval $(call tb_field,$(t),1): ; \
  $$(call sim_run,$(call tb_field,$(t),1),$(TB_LIST),kl_tb,$(call tb_field,$(t),7),$(call tb_args,$(t)))))

$(foreach t,$(AT_MEET_TESTS),$(eval vl-$(call tb_field,$(t),1): ; \
  $$(call vl_run,vl-$(call tb_field,$(t),1),$(TB_LIST),kl_tb,$(call tb_field,$(t),7),$(call tb_args,$(t)))))

.PHONY: $(AT_MEET_TARGETS) $(addprefix vl-,$(AT_MEET_TARGETS))
tb-at: $(AT_MEET_TARGETS)

VL_TB_TARGETS += $(addprefix vl-,$(AT_MEET_TARGETS))
tb-vl: $(addprefix vl-,$(AT_MEET_TARGETS))
TEST_TARGETS += $(AT_MEET_TARGETS)

# Atomics crossing an UPGRADE or an EVICT of their line, each order asserted
AT_CROSS_TESTS := \
  tb-at-upgrade:at_upgrade:1:64:8:4:247 \
  tb-at-evict:at_evict:1:64:8:4:248

AT_CROSS_TARGETS := $(foreach t,$(AT_CROSS_TESTS),$(call tb_field,$(t),1))

$(foreach t,$(AT_CROSS_TESTS),$(eval $(call tb_field,$(t),1): ; \
  $$(call sim_run,$(call tb_field,$(t),1),$(TB_LIST),kl_tb,$(call tb_field,$(t),7),$(call tb_args,$(t)))))

$(foreach t,$(AT_CROSS_TESTS),$(eval vl-$(call tb_field,$(t),1): ; \
  $$(call vl_run,vl-$(call tb_field,$(t),1),$(TB_LIST),kl_tb,$(call tb_field,$(t),7),$(call tb_args,$(t)))))

.PHONY: $(AT_CROSS_TARGETS) $(addprefix vl-,$(AT_CROSS_TARGETS))
tb-at: $(AT_CROSS_TARGETS)

VL_TB_TARGETS += $(addprefix vl-,$(AT_CROSS_TARGETS))
tb-vl: $(addprefix vl-,$(AT_CROSS_TARGETS))
TEST_TARGETS += $(AT_CROSS_TARGETS)

# Regulator measurements: rate accuracy at each slice count, the bound over
# setting changes, and class 0's miss latency beside a streaming class 1
# with and without its regulator, as target:test:slices:sets:ways:cores:seed
MBW_PERF_TESTS := \
  tb-mbw-rate-s1:mbw_rate:1:64:8:4:301 \
  tb-mbw-rate-s2:mbw_rate:2:64:8:8:302 \
  tb-mbw-rate-s4:mbw_rate:4:64:8:16:303 \
  tb-mbw-rate-s8:mbw_rate:8:64:16:16:304 \
  tb-mbw-rate-steps:mbw_rate_steps:1:64:8:4:305 \
  tb-mbw-isolation:mbw_isolation:8:64:16:16:306 \
  tb-mbw-isolation-open:mbw_isolation_open:8:64:16:16:307

MBW_PERF_TARGETS := $(foreach t,$(MBW_PERF_TESTS),$(call tb_field,$(t),1))

$(foreach t,$(MBW_PERF_TESTS),$(eval $(call tb_field,$(t),1): ; \
  $$(call sim_run,$(call tb_field,$(t),1),$(TB_LIST),kl_tb,$(call tb_field,$(t),7),$(call tb_args,$(t)))))

$(foreach t,$(MBW_PERF_TESTS),$(eval vl-$(call tb_field,$(t),1): ; \
  $$(call vl_run,vl-$(call tb_field,$(t),1),$(TB_LIST),kl_tb,$(call tb_field,$(t),7),$(call tb_args,$(t)))))

.PHONY: tb-mbw-perf $(MBW_PERF_TARGETS) $(addprefix vl-,$(MBW_PERF_TARGETS))
tb-mbw-perf: $(MBW_PERF_TARGETS)

VL_TB_TARGETS += $(addprefix vl-,$(MBW_PERF_TARGETS))
tb-vl: $(addprefix vl-,$(MBW_PERF_TARGETS))
TEST_TARGETS += $(MBW_PERF_TARGETS)

# Regulator directed tests: the design-review cases, setting changes, the
# stash class, atomics, flushes, reset and registers, as
# target:test:slices:sets:ways:cores:seed
MBW_DIRECTED_TESTS := \
  tb-mbw-dev-stream:mbw_dev_stream:1:64:8:4:311 \
  tb-mbw-victim-class:mbw_victim_class:1:64:8:4:312 \
  tb-mbw-lone-tracker:mbw_lone_tracker:1:64:8:4:313 \
  tb-mbw-lone-tracker-s4:mbw_lone_tracker:4:64:8:8:314 \
  tb-mbw-victim-release:mbw_victim_release:1:64:8:4:315 \
  tb-mbw-enable:mbw_enable:1:64:8:4:316 \
  tb-mbw-enable-s4:mbw_enable:4:64:8:8:317 \
  tb-mbw-rate-change:mbw_rate_change:1:64:8:4:318 \
  tb-mbw-slowest:mbw_slowest:1:64:8:4:319 \
  tb-mbw-slowest-s4:mbw_slowest:4:64:8:8:320 \
  tb-mbw-stash-order:mbw_stash_order:1:64:8:4:321 \
  tb-mbw-stash-order-s2:mbw_stash_order:2:64:8:4:322 \
  tb-mbw-atomic:mbw_atomic:1:64:8:4:323 \
  tb-mbw-flush:mbw_flush:1:64:8:4:324 \
  tb-mbw-reset:mbw_reset:1:64:8:4:325 \
  tb-mbw-reset-s4:mbw_reset:4:64:8:8:326 \
  tb-mbw-regs:mbw_regs:4:64:8:8:327 \
  tb-mbw-regs-s1:mbw_regs:1:64:8:4:328 \
  tb-mbw-regs-s8:mbw_regs:8:64:8:8:329

MBW_DIRECTED_TARGETS := $(foreach t,$(MBW_DIRECTED_TESTS),$(call tb_field,$(t),1))

$(foreach t,$(MBW_DIRECTED_TESTS),$(eval $(call tb_field,$(t),1): ; \
  $$(call sim_run,$(call tb_field,$(t),1),$(TB_LIST),kl_tb,$(call tb_field,$(t),7),$(call tb_args,$(t)))))

$(foreach t,$(MBW_DIRECTED_TESTS),$(eval vl-$(call tb_field,$(t),1): ; \
  $$(call vl_run,vl-$(call tb_field,$(t),1),$(TB_LIST),kl_tb,$(call tb_field,$(t),7),$(call tb_args,$(t)))))

.PHONY: tb-mbw $(MBW_DIRECTED_TARGETS) $(addprefix vl-,$(MBW_DIRECTED_TARGETS))
tb-mbw: $(MBW_DIRECTED_TARGETS)

VL_TB_TARGETS += $(addprefix vl-,$(MBW_DIRECTED_TARGETS))
tb-vl: $(addprefix vl-,$(MBW_DIRECTED_TARGETS))
TEST_TARGETS += $(MBW_DIRECTED_TARGETS)

# Retirement bound: a memory that answers after 4,500 cycles, and four
# cores crowding one set of a class with one way, as
# target:test:slices:sets:ways:cores:seed
BOUND_TESTS := \
  tb-slow-memory:slow_memory:1:64:8:4:401 \
  tb-one-way-crowd:one_way_crowd:1:64:8:4:411 \
  tb-one-way-crowd-seed2:one_way_crowd:1:64:8:4:412 \
  tb-one-way-crowd-seed3:one_way_crowd:1:64:8:4:413

BOUND_TARGETS := $(foreach t,$(BOUND_TESTS),$(call tb_field,$(t),1))

$(foreach t,$(BOUND_TESTS),$(eval $(call tb_field,$(t),1): ; \
  $$(call sim_run,$(call tb_field,$(t),1),$(TB_LIST),kl_tb,$(call tb_field,$(t),7),$(call tb_args,$(t)))))

$(foreach t,$(BOUND_TESTS),$(eval vl-$(call tb_field,$(t),1): ; \
  $$(call vl_run,vl-$(call tb_field,$(t),1),$(TB_LIST),kl_tb,$(call tb_field,$(t),7),$(call tb_args,$(t)))))

.PHONY: tb-bound $(BOUND_TARGETS) $(addprefix vl-,$(BOUND_TARGETS))
tb-bound: $(BOUND_TARGETS)

VL_TB_TARGETS += $(addprefix vl-,$(BOUND_TARGETS))
tb-vl: $(addprefix vl-,$(BOUND_TARGETS))
TEST_TARGETS += $(BOUND_TARGETS)

# Compile each build size of the testbench once into the simulator's cache,
# ahead of every test of that size. The compile run names no test, so the
# testbench stops at once.
TB_SIZED_TESTS := $(TB_TESTS) $(STASH_TB_TESTS) $(MNT_TESTS) $(STRESS_TESTS) $(AT_TESTS) \
  $(AT_REFETCH_TESTS) $(AT_GAP_TESTS) $(AT_MEET_TESTS) $(AT_CROSS_TESTS) $(MBW_PERF_TESTS) \
  $(MBW_DIRECTED_TESTS) $(BOUND_TESTS)

tb_size_of = $(call tb_field,$(1),3):$(call tb_field,$(1),4):$(call tb_field,$(1),5):$(call tb_field,$(1),6)
tb_build_name = tb-build-$(subst :,x,$(1))
tb_size_fields = $(call tb_size,$(call tb_field,$(1),1),$(call tb_field,$(1),2),$(call tb_field,$(1),3),$(call tb_field,$(1),4))
TB_BUILD_SIZES := $(sort $(foreach t,$(TB_SIZED_TESTS),$(call tb_size_of,$(t))) 8:2048:16:16)
TB_BUILD_TARGETS := $(foreach z,$(TB_BUILD_SIZES),$(call tb_build_name,$(z)))

$(foreach z,$(TB_BUILD_SIZES),$(eval $(call tb_build_name,$(z)): ; \
  $$(call sim_build,$(call tb_build_name,$(z)),$(TB_LIST),kl_tb,$(call tb_size_fields,$(z)) +TEST=build_only)))

$(foreach t,$(TB_SIZED_TESTS),$(eval $(call tb_field,$(t),1): | $(call tb_build_name,$(call tb_size_of,$(t)))))
tb-random-default: | $(call tb_build_name,8:2048:16:16)
tb-loop-plain: | $(call tb_build_name,1:256:16:4)
tb-loop-after-stream: | $(call tb_build_name,1:256:16:4)

.PHONY: $(TB_BUILD_TARGETS)
TEST_BUILD_TARGETS += $(TB_BUILD_TARGETS)

# Longest runs, as seen in the simulator at the sizes above
TEST_LONG_TARGETS += tb-loop-trace tb-loop-plain tb-loop-after-stream tb-mnt-mem-error-s8 \
  tb-mem-error-s8 \
  tb-evict-throughput tb-random-s8 tb-mnt-flush-cycles tb-stress-s8-chain tb-rand-init-s8 \
  tb-stash-random-s8 tb-random-default tb-rand-init-s4 tb-stress-s8 tb-mnt-flush-slice \
  tb-hit-isolation tb-rand-init tb-miss-throughput tb-reset-mid tb-stress-s4 tb-hit-bandwidth \
  tb-random tb-narrow-random tb-mnt-mem-error tb-stress-s4-chain tb-at-hotline-s8 \
  tb-mbw-isolation-open tb-mbw-isolation tb-mbw-rate-s8 tb-mbw-rate-s4
