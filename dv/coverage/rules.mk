# Line and branch coverage of the RTL

COV_DIR = $(abspath $(BUILD))/coverage
COV_CONFIG := dv/coverage/exclusions.vlt
COV_LIMIT := 90
COV_COMMA := ,
COV_EMPTY :=
COV_SPACE := $(COV_EMPTY) $(COV_EMPTY)

# Compile the generated C++ with light optimization to shorten the builds
COV_VL_FLAGS := -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

# Top-level builds as name:slices:sets:ways:cores. Every top-level test of a
# chosen build's size runs on it, apart from the known failures. The two
# chosen builds take the smallest and the largest slice, way and core counts
# that the tests use. COV_TOP can name others.
COV_TOP_SIZES := \
  top-1x64x8x4:1:64:8:4 \
  top-2x64x8x4:2:64:8:4 \
  top-2x64x8x8:2:64:8:8 \
  top-4x128x8x16:4:128:8:16 \
  top-8x64x16x16:8:64:16:16
COV_TOP ?= top-1x64x8x4 top-8x64x16x16
COV_TOP_BUILDS := $(foreach n,$(COV_TOP),$(filter $(n):%,$(COV_TOP_SIZES)))

# Tests of other sizes that run on a chosen build instead, as target:build.
# Most reach cover points that no test of the chosen sizes reaches, and each
# was seen to pass at its new size in the simulator.
COV_TOP_MOVED := \
  tb-random-s1:top-1x64x8x4 \
  tb-proto-slice-id:top-1x64x8x4 \
  tb-apb:top-8x64x16x16 \
  tb-backpressure:top-8x64x16x16 \
  tb-errlog-kinds:top-8x64x16x16 \
  tb-fill-error:top-8x64x16x16 \
  tb-hit-latency:top-8x64x16x16 \
  tb-mask-shrink:top-8x64x16x16 \
  tb-mem-error:top-8x64x16x16 \
  tb-mnt-all-random:top-8x64x16x16 \
  tb-mnt-flush-cycles:top-8x64x16x16 \
  tb-narrow-random:top-8x64x16x16 \
  tb-reset-mid:top-8x64x16x16 \
  tb-same-set-race:top-8x64x16x16 \
  tb-stash-bad-burst:top-8x64x16x16 \
  tb-stash-flag:top-8x64x16x16 \
  tb-stash-hol:top-8x64x16x16 \
  tb-stash-mem-error:top-8x64x16x16 \
  tb-stash-merge-fail:top-8x64x16x16 \
  tb-stash-noalloc:top-8x64x16x16 \
  tb-stash-one-way:top-8x64x16x16 \
  tb-stash-partial:top-8x64x16x16 \
  tb-stash-race:top-8x64x16x16 \
  tb-stash-random-s2:top-8x64x16x16 \
  tb-stash-reset:top-8x64x16x16 \
  tb-upgrade-race:top-8x64x16x16

# Unit builds as name:filelist:top:parameters, parameters joined by commas.
# A unit testbench whose lines and branches the top-level runs reach in full
# is left out of the set, which shortens the run by its build (the event
# buffer, tag array and maintenance engine, and the library tests apart from
# the masked RAM). Those testbenches still run in make test.
COV_UNIT_BUILDS := \
  data:dv/unit/data/data.f:tb_kl_data: \
  fab:dv/unit/fab/fab.f:tb_kl_fab: \
  fab-dout:dv/unit/fab/fab_dout.f:tb_kl_fab_dout: \
  lib-ram-masked:dv/unit/lib/lib.f:tb_kl_lib_ram:-GMASKED=1,-GDEPTH=512,-GWIDTH=880 \
  pipe:dv/unit/pipe/pipe.f:tb_kl_pipe: \
  regs:dv/unit/regs/regs.f:tb_kl_regs: \
  sregs:dv/unit/regs/regs.f:tb_kl_sregs: \
  repl:dv/unit/repl/repl.f:tb_kl_repl: \
  stash:dv/unit/stash/stash.f:tb_kl_stash: \
  trk:dv/unit/trk/trk.f:tb_kl_trk: \
  trk-directed:dv/unit/trk/trk_directed.f:tb_kl_trk_directed:

# Unit runs as name:build:seed:plusargs, plusargs joined by commas
COV_UNIT_RUNS := \
  data-random:data:1:+TEST=random \
  data-order:data:2:+TEST=order \
  data-hitstorm:data:3:+TEST=hitstorm \
  data-ecc:data:4:+TEST=ecc \
  data-reset:data:6:+TEST=reset \
  data-merge:data:7:+TEST=merge \
  data-poison:data:8:+TEST=poison \
  data-scrub:data:9:+TEST=scrub \
  fab-random:fab:1:+test=random \
  fab-saturate:fab:2:+test=saturate \
  fab-dout-latency:fab-dout:11:+test=latency \
  fab-dout-saturate:fab-dout:12:+test=saturate \
  fab-dout-random:fab-dout:13:+test=random \
  fab-dout-mixed:fab-dout:14:+test=mixed \
  lib-ram-masked:lib-ram-masked:43: \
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
  trk-random:trk:31:+test=random \
  trk-chain:trk:32:+test=chain \
  trk-pools:trk:33:+test=pools \
  trk-noway:trk:34:+test=noway \
  trk-sink:trk:35:+test=sink \
  trk-bound:trk:36:+test=bound \
  trk-proto:trk:37:+test=proto \
  trk-reset:trk:38:+test=reset \
  trk-stash:trk-directed:42:+test=stash \
  trk-sw-wait:trk-directed:43:+test=sw_wait \
  trk-mnt:trk-directed:44:+test=mnt

cov_field = $(word $(2),$(subst :, ,$(1)))
cov_list = $(subst $(COV_COMMA),$(COV_SPACE),$(1))
cov_join = $(subst $(COV_SPACE),:,$(1))

# Top-level runs from the test tables: every test of a build's size
cov_test_size = $(call cov_join,$(wordlist 3,6,$(subst :, ,$(1))))
cov_build_size = $(call cov_join,$(wordlist 2,5,$(subst :, ,$(1))))
cov_build_for = $(firstword $(foreach b,$(COV_TOP_BUILDS), \
  $(if $(filter $(1),$(call cov_build_size,$(b))),$(call cov_field,$(b),1))))
cov_moved_to = $(filter $(COV_TOP),$(call cov_field,$(filter $(call cov_field,$(1),1):%,$(COV_TOP_MOVED)),2))
cov_top_build = $(or $(call cov_moved_to,$(1)),$(call cov_build_for,$(call cov_test_size,$(1))))
cov_top_run = $(if $(call cov_top_build,$(1)), \
  $(call cov_field,$(1),1):$(call cov_top_build,$(1)):$(call cov_field,$(1),7):+TEST=$(call cov_field,$(1),2))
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

# A range of lines excluded must still hold one whole constant function,
# from its function line to its endfunction line
cov_check_ranges = sed -nE 's/^coverage_off -file "\*\/([^"]*)" -lines ([0-9]+)-([0-9]+)$$/\1 \2 \3/p' \
  $(COV_CONFIG) | while read -r file first last; do \
  sed -n "$${first}p" $$file | grep -Eq '^\s*function\b' \
  && sed -n "$${last}p" $$file | grep -Eq '^\s*endfunction\b' \
  || { echo "[coverage] lines $$first-$$last of $$file no longer hold one constant function"; exit 1; }; \
  done

coverage:
	@$(call need_tool,$(VERILATOR)); $(call need_tool,$(VL_COVERAGE)); $(call need_tool,$(LCOV))
	@$(cov_check_exclusions) || { echo "[coverage] every exclusion needs a reason"; exit 1; }
	@$(cov_check_ranges)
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
