# Protocol models, run by make model

MODEL_DIR := build/model
RUMUR ?= rumur
MODEL_CC ?= cc
MODEL_CFLAGS := -std=gnu11 -O2 -mcx16
MODEL_THREADS ?= 2
MODEL_TIMEOUT ?= 300
MODEL_NAMES := kl_protocol kl_protocol_pools kl_protocol_atomic kl_protocol_atomic_errors \
  kl_pipeline kl_pipeline_data

MODEL_TARGETS += $(addprefix model-,$(MODEL_NAMES))

# Generate and compile a verifier
$(MODEL_DIR)/%: dv/protocol/%.m
	@mkdir -p $(MODEL_DIR)
	@echo "[model] generating the verifier for $*"
	@$(RUMUR) --quiet --threads $(MODEL_THREADS) --pack-state off --deadlock-detection stuck --output $@.c $<
	@echo "[model] compiling $*"
	@$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $@.c -lpthread

# The message model with one general tracker beside the write-back reserve,
# so that reads use up the general pool and write-backs fall back into it
$(MODEL_DIR)/kl_protocol_pools.m: dv/protocol/kl_protocol.m
	@mkdir -p $(MODEL_DIR)
	@sed -e 's/^  NUM_GEN: .*/  NUM_GEN: 1;/' -e 's/^  NUM_TRK: .*/  NUM_TRK: 2;/' \
	  -e 's/^  WB_FALLBACK: .*/  WB_FALLBACK: true;/' $< > $@

$(MODEL_DIR)/kl_protocol_pools: $(MODEL_DIR)/kl_protocol_pools.m
	@echo "[model] generating the verifier for kl_protocol_pools"
	@$(RUMUR) --quiet --threads $(MODEL_THREADS) --pack-state off --deadlock-detection stuck --output $@.c $<
	@echo "[model] compiling kl_protocol_pools"
	@$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $@.c -lpthread

# The message model with far atomics, two requests per core and values that
# never wrap. Memory write errors are left to the main run.
$(MODEL_DIR)/kl_protocol_atomic.m: dv/protocol/kl_protocol.m
	@mkdir -p $(MODEL_DIR)
	@sed -e 's/^  ATOMICS: .*/  ATOMICS: true;/' -e 's/^  BUDGET: .*/  BUDGET: 2;/' \
	  -e 's/^  MAX_VALUE: .*/  MAX_VALUE: 5;/' -e 's/^  MEM_WRITE_ERRORS: .*/  MEM_WRITE_ERRORS: false;/' $< > $@

$(MODEL_DIR)/kl_protocol_atomic: $(MODEL_DIR)/kl_protocol_atomic.m
	@echo "[model] generating the verifier for kl_protocol_atomic"
	@$(RUMUR) --quiet --threads $(MODEL_THREADS) --pack-state off --deadlock-detection stuck --output $@.c $<
	@echo "[model] compiling kl_protocol_atomic"
	@$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $@.c -lpthread

# The atomic run with uncorrectable words at the read-modify-write
$(MODEL_DIR)/kl_protocol_atomic_errors.m: $(MODEL_DIR)/kl_protocol_atomic.m
	@sed -e 's/^  AT_DATA_ERRORS: .*/  AT_DATA_ERRORS: true;/' $< > $@

$(MODEL_DIR)/kl_protocol_atomic_errors: $(MODEL_DIR)/kl_protocol_atomic_errors.m
	@echo "[model] generating the verifier for kl_protocol_atomic_errors"
	@$(RUMUR) --quiet --threads $(MODEL_THREADS) --pack-state off --deadlock-detection stuck --output $@.c $<
	@echo "[model] compiling kl_protocol_atomic_errors"
	@$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $@.c -lpthread

# The pipeline model with the data array, its queue and the free order of
# the final write, the DATA answer and the array write. Every request takes
# both ways, to stay within the time limit.
$(MODEL_DIR)/kl_pipeline_data.m: dv/protocol/kl_pipeline.m
	@mkdir -p $(MODEL_DIR)
	@sed -e 's/^  DATA_ARRAY: .*/  DATA_ARRAY: true;/' -e 's/^  WAY0_MASKS: .*/  WAY0_MASKS: false;/' $< > $@

$(MODEL_DIR)/kl_pipeline_data: $(MODEL_DIR)/kl_pipeline_data.m
	@echo "[model] generating the verifier for kl_pipeline_data"
	@$(RUMUR) --quiet --threads $(MODEL_THREADS) --pack-state off --deadlock-detection stuck --output $@.c $<
	@echo "[model] compiling kl_pipeline_data"
	@$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $@.c -lpthread

# Run a verifier, keep its log and fail on any error or on the time limit
define model_rule
model-$(1): $(MODEL_DIR)/$(1)
	@echo "[model] checking $(1), limit $(MODEL_TIMEOUT) s"
	@start=$$$$(date +%s); \
	timeout $(MODEL_TIMEOUT) $(MODEL_DIR)/$(1) > $(MODEL_DIR)/$(1).log 2>&1; rc=$$$$?; \
	end=$$$$(date +%s); \
	grep -E "states, .* rules fired|error\(s\) found|failed|deadlock" $(MODEL_DIR)/$(1).log | sed 's/^[[:space:]]*/[model] /'; \
	if [ $$$$rc -eq 124 ]; then echo "[model] $(1) FAILED: over the time limit"; exit 1; fi; \
	if [ $$$$rc -ne 0 ]; then echo "[model] $(1) FAILED after $$$$((end - start)) s, see $(MODEL_DIR)/$(1).log"; exit 1; fi; \
	echo "[model] $(1) passed in $$$$((end - start)) s"
endef
$(foreach m,$(MODEL_NAMES),$(eval $(call model_rule,$(m))))
