# Reference model tests

REPL_TARGET_F := dv/unit/model/repl_target.f
REPL_RECIPE := $(ROOT)/dv/tests/cases/nested_loop.recipe

TEST_TARGETS += test-repl-target

.PHONY: test-repl-target

# Pseudo-LIFO against LRU on the nested-loop trace
test-repl-target:
	$(call sim_run,repl-target,$(REPL_TARGET_F),tb_repl_target,1,+RECIPE=$(REPL_RECIPE))
