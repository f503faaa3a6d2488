# Mutation tests

MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_IDS := $(shell awk -F'\t' '$$1 ~ /^M[0-9]+$$/ {print $$1}' $(MUTANT_TABLE))
MUTANT_TARGETS += $(addprefix mutant-,$(MUTANT_IDS))

.PHONY: mutants $(MUTANT_TARGETS)

# One row on its own, for example make mutant-M07
$(addprefix mutant-,$(MUTANT_IDS)): mutant-%:
	@dv/mutants/run.sh $*

# Every row whose test passes unchanged, three at a time
mutants:
	@MUTANT_JOBS=3 dv/mutants/run.sh --all
