# Reference model tests

MODEL_UNIT_F := dv/unit/model/model_unit.f
REPL_TARGET_F := dv/unit/model/repl_target.f
REPL_RECIPE := $(ROOT)/dv/tests/cases/nested_loop.recipe

TEST_TARGETS += test-model test-model-vl test-repl-target test-repl-target-vl

.PHONY: test-model test-model-vl test-repl-target test-repl-target-vl

# Directed checks of the model against worked cases
test-model:
	$(call sim_run,model-unit,$(MODEL_UNIT_F),tb_model_unit,1,+TEST=all)

# The same checks built by Verilator
test-model-vl:
	$(call vl_run,model-unit,$(MODEL_UNIT_F),tb_model_unit,1,+TEST=all)

# Pseudo-LIFO against LRU on the nested-loop trace
test-repl-target:
	$(call sim_run,repl-target,$(REPL_TARGET_F),tb_repl_target,1,+RECIPE=$(REPL_RECIPE))

# The same trace built by Verilator
test-repl-target-vl:
	$(call vl_run,repl-target,$(REPL_TARGET_F),tb_repl_target,1,+RECIPE=$(REPL_RECIPE))

# Pseudo-LIFO against LRU on plain loops with only far reuse
REPL_PLAIN_GEOMETRIES := 256x16 128x16 64x8
REPL_PLAIN_TARGETS := $(foreach g,$(REPL_PLAIN_GEOMETRIES),test-repl-loop-$(g) test-repl-loop-$(g)-vl)
REPL_PLAIN_MIN_EPOCHS := 4

TEST_TARGETS += $(REPL_PLAIN_TARGETS)

.PHONY: $(REPL_PLAIN_TARGETS)

$(foreach g,$(REPL_PLAIN_GEOMETRIES),$(eval test-repl-loop-$(g): ; \
  $$(call sim_run,repl-loop-$(g),$$(REPL_TARGET_F),tb_repl_target,1,\
  +RECIPE=$$(ROOT)/dv/tests/cases/plain_loop_$(g).recipe +MIN_EPOCHS=$$(REPL_PLAIN_MIN_EPOCHS))))

$(foreach g,$(REPL_PLAIN_GEOMETRIES),$(eval test-repl-loop-$(g)-vl: ; \
  $$(call vl_run,repl-loop-$(g),$$(REPL_TARGET_F),tb_repl_target,1,\
  +RECIPE=$$(ROOT)/dv/tests/cases/plain_loop_$(g).recipe +MIN_EPOCHS=$$(REPL_PLAIN_MIN_EPOCHS))))

# Same loop at the full-size slice, outside CI for its run time
.PHONY: test-repl-loop-2048x16

test-repl-loop-2048x16:
	$(call sim_run,repl-loop-2048x16,$(REPL_TARGET_F),tb_repl_target,1,\
	  +RECIPE=$(ROOT)/dv/tests/cases/plain_loop_2048x16.recipe +MIN_EPOCHS=$(REPL_PLAIN_MIN_EPOCHS))

# Pseudo-LIFO against LRU on a plain loop that follows dead lines, from a
# stream alone or from a prior loop and then a stream
REPL_AFTER_CASES := stream-256x16 stream-64x8 loop-256x16 loop-64x8
REPL_AFTER_TARGETS := $(foreach c,$(REPL_AFTER_CASES),test-repl-after-$(c))

# At 64 sets the loop allocates about 8,000 lines, which hold one or two
# epoch ends of 4,096 allocations, depending on where the phases before the
# loop left the fill count
repl_after_args = +RECIPE=$(ROOT)/dv/tests/cases/after_$(subst -,_,$(1)).recipe \
  +MIN_EPOCHS=$(if $(findstring 64x8,$(1)),1,4) +RETAIN_FROM=2

TEST_TARGETS += $(REPL_AFTER_TARGETS) test-repl-after-vl

.PHONY: $(REPL_AFTER_TARGETS) test-repl-after-vl

$(foreach c,$(REPL_AFTER_CASES),$(eval test-repl-after-$(c): ; \
  $$(call sim_run,repl-after-$(c),$$(REPL_TARGET_F),tb_repl_target,1,$(call repl_after_args,$(c)))))

# The four cases in Verilator, on one build
test-repl-after-vl:
	$(call vl_run,repl-after,$(REPL_TARGET_F),tb_repl_target,1,$(call repl_after_args,stream-256x16))
	$(call vl_run,repl-after,$(REPL_TARGET_F),tb_repl_target,1,$(call repl_after_args,stream-64x8))
	$(call vl_run,repl-after,$(REPL_TARGET_F),tb_repl_target,1,$(call repl_after_args,loop-256x16))
	$(call vl_run,repl-after,$(REPL_TARGET_F),tb_repl_target,1,$(call repl_after_args,loop-64x8))

# Maintenance flows through the scoreboard, with planted faults
MODEL_MNT_F := dv/unit/model/model_mnt.f
TEST_TARGETS += test-model-mnt

.PHONY: test-model-mnt

test-model-mnt:
	$(call sim_run,model-mnt,$(MODEL_MNT_F),tb_model_mnt,1,)

TEST_TARGETS += test-model-mnt-vl

.PHONY: test-model-mnt-vl

test-model-mnt-vl:
	$(call vl_run,model-mnt,$(MODEL_MNT_F),tb_model_mnt,1,)

# Atomic flows through the scoreboard, with planted faults
MODEL_ATOMIC_F := dv/unit/model/model_atomic.f
TEST_TARGETS += test-model-atomic test-model-atomic-vl

.PHONY: test-model-atomic test-model-atomic-vl

test-model-atomic:
	$(call sim_run,model-atomic,$(MODEL_ATOMIC_F),tb_model_atomic,1,)

test-model-atomic-vl:
	$(call vl_run,model-atomic,$(MODEL_ATOMIC_F),tb_model_atomic,1,)

# Pseudo-LIFO returning to retaining from stuck states
REPL_RECOVER_F := dv/unit/model/repl_recover.f
REPL_RECOVER_CASES := a b c d e
REPL_RECOVER_GEOMETRIES := 256x16 64x8
REPL_RECOVER_TARGETS := $(foreach c,$(REPL_RECOVER_CASES),$(foreach g,$(REPL_RECOVER_GEOMETRIES),test-repl-recover-$(c)-$(g)))

# Give case c the shortest epoch at 64 sets, so that the epoch number comes
# round within the loop there as well
repl_recover_args = +CASE=$(1) +SETS=$(word 1,$(subst x, ,$(2))) +WAYS=$(word 2,$(subst x, ,$(2))) \
  $(if $(filter c-64x8,$(1)-$(2)),+EPOCH_LOG2=10)

TEST_TARGETS += $(REPL_RECOVER_TARGETS)
KNOWN_FAIL_TARGETS += test-repl-recover-d-256x16 test-repl-recover-d-64x8

.PHONY: test-repl-recover test-repl-recover-full $(REPL_RECOVER_TARGETS)

test-repl-recover: $(REPL_RECOVER_TARGETS)

$(foreach c,$(REPL_RECOVER_CASES),$(foreach g,$(REPL_RECOVER_GEOMETRIES),$(eval \
  test-repl-recover-$(c)-$(g): ; \
  $$(call sim_run,repl-recover-$(c)-$(g),$$(REPL_RECOVER_F),tb_repl_recover,1,$(call repl_recover_args,$(c),$(g))))))

# Case b built by Verilator
TEST_TARGETS += test-repl-recover-b-256x16-vl

.PHONY: test-repl-recover-b-256x16-vl

test-repl-recover-b-256x16-vl:
	$(call vl_run,repl-recover-b-256x16,$(REPL_RECOVER_F),tb_repl_recover,1,$(call repl_recover_args,b,256x16))

# Case b at full size, outside CI: a stream of one capacity, then 10 passes
test-repl-recover-full:
	$(call sim_run,repl-recover-full,$(REPL_RECOVER_F),tb_repl_recover,1,+CASE=b +SETS=2048 +WAYS=16 +STREAM=1 +PASSES=10)
