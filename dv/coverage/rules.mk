# Line and branch coverage of the RTL

COV_DIR = $(abspath $(BUILD))/coverage
COV_CONFIG := dv/coverage/exclusions.vlt
COV_LIMIT := 90
COV_COMMA := ,
COV_EMPTY :=
COV_SPACE := $(COV_EMPTY) $(COV_EMPTY)

# The generated C++ is compiled with light optimization, which halves the
# build time of a testbench against the default and still runs faster.
COV_VL_FLAGS := -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

# Top-level builds as name:slices:sets:ways:cores. Every top-level test of a
# chosen build's size runs on it, apart from the known failures. A top-level
# build takes about seven times as long as the tracker testbench, so only the
# one-slice build is chosen unless COV_TOP is given.
COV_TOP_SIZES := \
  top-1x64x8x4:1:64:8:4 \
  top-2x64x8x4:2:64:8:4 \
  top-2x64x8x8:2:64:8:8 \
  top-4x128x8x16:4:128:8:16
COV_TOP ?= top-1x64x8x4
COV_TOP_BUILDS := $(foreach n,$(COV_TOP),$(filter $(n):%,$(COV_TOP_SIZES)))

# Unit builds as name:filelist:top:parameters, parameters joined by commas
COV_UNIT_BUILDS := \
  data:dv/unit/data/data.f:tb_kl_data: \
  evb:dv/unit/evb/evb.f:tb_kl_evb: \
  fab:dv/unit/fab/fab.f:tb_kl_fab: \
  fab-dout:dv/unit/fab/fab_dout.f:tb_kl_fab_dout: \
  lib-fifo:dv/unit/lib/lib.f:tb_kl_lib_fifo: \
  lib-arb:dv/unit/lib/lib.f:tb_kl_lib_arb: \
  lib-secded:dv/unit/lib/lib.f:tb_kl_lib_secded: \
  lib-ram-sp:dv/unit/lib/lib.f:tb_kl_lib_ram:-GDEPTH=512,-GWIDTH=880 \
  lib-ram-1r1w:dv/unit/lib/lib.f:tb_kl_lib_ram:-GDUAL=1,-GDEPTH=64,-GWIDTH=512 \
  lib-ram-masked:dv/unit/lib/lib.f:tb_kl_lib_ram:-GMASKED=1,-GDEPTH=512,-GWIDTH=880 \
  lib-reset-sync:dv/unit/lib/lib.f:tb_kl_lib_reset_sync: \
  mnt:dv/unit/mnt/mnt.f:tb_kl_mnt: \
  pipe:dv/unit/pipe/pipe.f:tb_kl_pipe: \
  regs:dv/unit/regs/regs.f:tb_kl_regs: \
  sregs:dv/unit/regs/regs.f:tb_kl_sregs: \
  repl:dv/unit/repl/repl.f:tb_kl_repl: \
  stash:dv/unit/stash/stash.f:tb_kl_stash: \
  tag:dv/unit/tag/tag.f:tb_kl_tag: \
  trk:dv/unit/trk/trk.f:tb_kl_trk:

# Unit runs as name:build:seed:plusargs, plusargs joined by commas
COV_UNIT_RUNS := \
  data-random:data:1:+TEST=random \
  data-order:data:2:+TEST=order \
  data-hitstorm:data:3:+TEST=hitstorm \
  data-ecc:data:4:+TEST=ecc \
  data-reset:data:6:+TEST=reset \
  data-merge:data:7:+TEST=merge \
  data-poison:data:8:+TEST=poison \
  evb-random:evb:1:+test=random \
  evb-stream:evb:2:+test=stream \
  fab-random:fab:1:+test=random \
  fab-saturate:fab:2:+test=saturate \
  fab-dout-latency:fab-dout:11:+test=latency \
  fab-dout-saturate:fab-dout:12:+test=saturate \
  fab-dout-random:fab-dout:13:+test=random \
  fab-dout-mixed:fab-dout:14:+test=mixed \
  lib-fifo:lib-fifo:1:+test=random \
  lib-arb:lib-arb:11: \
  lib-secded:lib-secded:21: \
  lib-ram-sp:lib-ram-sp:32: \
  lib-ram-1r1w:lib-ram-1r1w:37: \
  lib-ram-masked:lib-ram-masked:43: \
  lib-reset-sync:lib-reset-sync:51: \
  mnt-rules:mnt:1: \
  pipe-random:pipe:1:+test=random,+seed=1 \
  pipe-table:pipe:6:+test=table,+seed=6 \
  pipe-chain-evb:pipe:8:+test=chain_evb,+seed=8 \
  pipe-busy-hold:pipe:9:+test=busy_hold,+seed=9 \
  pipe-replay:pipe:10:+test=replay,+seed=10 \
  pipe-bank:pipe:11:+test=bank,+seed=11 \
  pipe-age:pipe:13:+test=age,+seed=13 \
  regs-random:regs:1:+test=random \
  regs-reset:regs:4:+test=reset \
  regs-irq:regs:5:+test=irq \
  regs-timeout:regs:7:+test=timeout \
  regs-reset-mid:regs:8:+test=reset_mid \
  regs-reset-setup:regs:10:+test=reset_setup \
  sregs-default:sregs:11: \
  repl-random:repl:1:+TEST=random \
  stash-split:stash:41:+test=split \
  stash-read:stash:42:+test=read \
  stash-mixed:stash:43:+test=mixed \
  stash-errors:stash:44:+test=errors \
  stash-order:stash:45:+test=order \
  stash-backpressure:stash:46:+test=backpressure \
  stash-reset:stash:48:+test=reset \
  tag-init:tag:1:+TEST=init \
  tag-random:tag:2:+TEST=random \
  tag-bank:tag:4:+TEST=bank \
  tag-ecc:tag:6:+TEST=ecc \
  tag-reset:tag:8:+TEST=reset \
  trk-random:trk:31:+test=random \
  trk-chain:trk:32:+test=chain \
  trk-pools:trk:33:+test=pools \
  trk-noway:trk:34:+test=noway \
  trk-sink:trk:35:+test=sink \
  trk-bound:trk:36:+test=bound \
  trk-proto:trk:37:+test=proto \
  trk-reset:trk:38:+test=reset

cov_field = $(word $(2),$(subst :, ,$(1)))
cov_list = $(subst $(COV_COMMA),$(COV_SPACE),$(1))
cov_join = $(subst $(COV_SPACE),:,$(1))

# Top-level runs from the test tables: every test of a build's size
cov_test_size = $(call cov_join,$(wordlist 3,6,$(subst :, ,$(1))))
cov_build_size = $(call cov_join,$(wordlist 2,5,$(subst :, ,$(1))))
cov_build_for = $(firstword $(foreach b,$(COV_TOP_BUILDS), \
  $(if $(filter $(1),$(call cov_build_size,$(b))),$(call cov_field,$(b),1))))
cov_top_run = $(if $(call cov_build_for,$(call cov_test_size,$(1))), \
  $(call cov_field,$(1),1):$(call cov_build_for,$(call cov_test_size,$(1))):$(call cov_field,$(1),7):+TEST=$(call cov_field,$(1),2))
COV_TOP_RUNS := $(strip $(foreach t,$(TB_TESTS) $(STASH_TB_TESTS) $(MNT_TESTS), \
  $(if $(filter $(call cov_field,$(t),1),$(KNOWN_FAIL_TARGETS)),,$(call cov_top_run,$(t)))))

COV_RUNS := $(COV_TOP_RUNS) $(COV_UNIT_RUNS)
COV_RUN_NAMES := $(foreach r,$(COV_RUNS),$(call cov_field,$(r),1))

# A build is made again only when a source, the exclusions or these rules
# are newer than its binary
COV_SOURCES := $(shell find rtl dv -type f \( -name '*.v' -o -name '*.vh' -o -name '*.sv' \
  -o -name '*.svh' -o -name '*.f' \)) $(COV_CONFIG) dv/coverage/rules.mk tools/tools.mk

# Build one testbench with coverage: $(call cov_build,NAME,FILELIST,TOP,PARAMS)
define cov_build
@$(call need_tool,$(VERILATOR)); \
mkdir -p $(COV_DIR)/build/$(1); \
rm -f $(COV_DIR)/build/$(1)/obj/V$(3); \
echo "[coverage] building $(1): $(3) $(4)"; \
start=$$(date +%s); \
cd $(COV_DIR)/build/$(1) && $(VERILATOR) $(VL_FLAGS) $(VL_COVERAGE_FLAGS) $(COV_VL_FLAGS) $(ROOT)/$(COV_CONFIG) \
  $(call list_opts,$(2)) --top-module $(3) -Mdir obj $(4) > build.log 2>&1 \
  || { echo "[coverage] $(1): build failed, see $(COV_DIR)/build/$(1)/build.log"; \
  grep -m 20 '%Error' build.log; exit 1; }; \
echo "[coverage] built $(1) in $$(( $$(date +%s) - start )) s"
endef

# Run one build and keep its data: $(call cov_run,NAME,BUILD,TOP,SEED,PLUSARGS)
define cov_run
@mkdir -p $(COV_DIR)/run/$(1); \
cd $(COV_DIR)/run/$(1) && rm -f coverage.dat run.log passed; \
echo "[coverage] running $(1) on $(2)"; \
start=$$(date +%s); \
$(COV_DIR)/build/$(2)/obj/V$(3) +verilator+seed+$(4) $(VL_RUN_FLAGS) $(5) > run.log 2>&1; rc=$$?; \
if [ $$rc -eq 0 ] && grep -q 'TEST PASSED' run.log && [ -s coverage.dat ] \
  && ! grep -Eq 'TEST FAILED|\b(Error|ERROR|FATAL|Fatal)\b' run.log; then \
  touch passed; echo "[coverage] $(1) passed in $$(( $$(date +%s) - start )) s"; \
else \
  echo "[coverage] $(1) FAILED (exit $$rc, log $(COV_DIR)/run/$(1)/run.log)"; \
  grep -E 'TEST FAILED|\b(Error|ERROR|FATAL|Fatal)\b' run.log | head -n 10; \
  exit 1; \
fi
endef

COV_BUILD_TARGETS := $(foreach b,$(COV_UNIT_BUILDS) $(COV_TOP_BUILDS),cov-build-$(call cov_field,$(b),1))
COV_RUN_TARGETS := $(addprefix cov-run-,$(COV_RUN_NAMES))

.PHONY: coverage coverage-report $(COV_BUILD_TARGETS) $(COV_RUN_TARGETS)

cov_binary = $(COV_DIR)/build/$(1)/obj/V$(2)

$(foreach b,$(COV_UNIT_BUILDS),$(eval cov-build-$(call cov_field,$(b),1): \
  $(call cov_binary,$(call cov_field,$(b),1),$(call cov_field,$(b),3))))
$(foreach b,$(COV_UNIT_BUILDS),$(eval $(call cov_binary,$(call cov_field,$(b),1),$(call cov_field,$(b),3)): $(COV_SOURCES) ; \
  $$(call cov_build,$(call cov_field,$(b),1),$(call cov_field,$(b),2),$(call cov_field,$(b),3),$(call cov_list,$(call cov_field,$(b),4)))))

$(foreach b,$(COV_TOP_BUILDS),$(eval cov-build-$(call cov_field,$(b),1): $(call cov_binary,$(call cov_field,$(b),1),kl_tb)))
$(foreach b,$(COV_TOP_BUILDS),$(eval $(call cov_binary,$(call cov_field,$(b),1),kl_tb): $(COV_SOURCES) ; \
  $$(call cov_build,$(call cov_field,$(b),1),$(TB_LIST),kl_tb,$(call tb_size,$(call cov_field,$(b),2),$(call cov_field,$(b),3),$(call cov_field,$(b),4),$(call cov_field,$(b),5)))))

cov_top_of = $(call cov_field,$(filter $(1):%,$(COV_UNIT_BUILDS)),3)
$(foreach r,$(COV_RUNS),$(eval cov-run-$(call cov_field,$(r),1): cov-build-$(call cov_field,$(r),2) ; \
  $$(call cov_run,$(call cov_field,$(r),1),$(call cov_field,$(r),2),$(or $(call cov_top_of,$(call cov_field,$(r),2)),kl_tb),$(call cov_field,$(r),3),$(call cov_list,$(call cov_field,$(r),4)))))

# Every exclusion must carry a reason: a comment right above it, or above
# the group of exclusions that it closes
cov_check_exclusions = awk '/^coverage_off/ { if (prev !~ /^\/\/ ./ && !(prev ~ /^coverage_off/ && good)) { \
  print FILENAME ":" FNR ": exclusion without a reason"; bad = 1; good = 0 } else good = 1 } \
  { prev = $$0 } END { exit bad }' $(COV_CONFIG)

coverage:
	@$(call need_tool,$(VERILATOR)); $(call need_tool,$(VL_COVERAGE)); $(call need_tool,$(LCOV))
	@$(cov_check_exclusions) || { echo "[coverage] every exclusion needs a reason"; exit 1; }
	@rm -rf $(COV_DIR)/run; mkdir -p $(COV_DIR)
	@echo "[coverage] $(words $(COV_BUILD_TARGETS)) builds, $(words $(COV_RUNS)) runs"
	@start=$$(date +%s); status=0; \
	$(MAKE) --no-print-directory -k $(COV_RUN_TARGETS) || status=1; \
	echo "[coverage] builds and runs took $$(( $$(date +%s) - start )) s"; \
	passed=""; failed=""; \
	for run in $(COV_RUN_NAMES); do \
	  if [ -f $(COV_DIR)/run/$$run/passed ]; then passed="$$passed $$run"; else failed="$$failed $$run"; fi; \
	done; \
	[ -n "$$passed" ] && { VL_COVERAGE=$(VL_COVERAGE) LCOV=$(LCOV) dv/coverage/report.sh $(COV_DIR) $(COV_LIMIT) $$passed || status=1; }; \
	if [ -n "$$failed" ] || [ $$status -ne 0 ]; then \
	  echo "[coverage] FAIL$${failed:+: these runs did not pass, so their data is left out:$$failed}"; exit 1; \
	fi

# Merge and report the data of the last runs again
coverage-report:
	@VL_COVERAGE=$(VL_COVERAGE) LCOV=$(LCOV) dv/coverage/report.sh $(COV_DIR) $(COV_LIMIT) $(COV_RUN_NAMES)
