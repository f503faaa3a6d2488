# Mutation tests

MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_IDS := $(shell awk -F'\t' '$$1 ~ /^M[0-9]+$$/ {print $$1}' $(MUTANT_TABLE))
MUTANT_TARGETS += $(addprefix mutant-,$(MUTANT_IDS))
MUTANT_JOBS ?= 3
MUTANT_COMMA := ,
MUTANT_EMPTY :=
MUTANT_SPACE := $(MUTANT_EMPTY) $(MUTANT_EMPTY)
MUTANT_RUN = MUTANT_OUT=$(BUILD)/mutants MUTANT_JOBS=$(MUTANT_JOBS) \
  MUTANT_PASSED=$(abspath $(RESULT_DIR)) MUTANT_PROVED=$(abspath $(BUILD))/formal \
  MUTANT_GROUPS="$(MUTANT_GROUPS)" dv/mutants/run.sh

.PHONY: mutants mutant-proofs $(MUTANT_TARGETS)

# One row on its own, for example make mutant-M07
$(addprefix mutant-,$(MUTANT_IDS)): mutant-%:
	@$(MUTANT_RUN) $*

# Every row whose test passes unchanged, MUTANT_JOBS at a time
mutants:
	@$(MUTANT_RUN) --all; rc=$$?; $(call took,mutants); exit $$rc

# The equivalence proofs alone
mutant-proofs:
	@$(MUTANT_RUN) --proofs

# Stash tests through the slices, the test of the slice stash rows. The
# shortest run first, so that a killed row stops early.
STASH_FLOW_TESTS := tb-stash-slice tb-stash-bad-burst tb-stash-noalloc tb-stash-one-way \
  tb-stash-merge-fail tb-stash-poison tb-stash-partial tb-stash-race tb-stash-slice-s2 \
  tb-stash-flag tb-stash-random-s1 tb-stash-backpressure tb-stash-reset tb-stash-random-s2

.PHONY: tb-stash-flows
tb-stash-flows: $(STASH_FLOW_TESTS)

MUTANT_GROUPS += tb-stash-flows=$(subst $(MUTANT_SPACE),$(MUTANT_COMMA),$(strip $(STASH_FLOW_TESTS)))
