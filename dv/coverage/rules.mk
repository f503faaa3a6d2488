# Line and branch coverage of the RTL

COV_DIR = $(abspath $(BUILD))/coverage
COV_CONFIG := dv/coverage/exclusions.vlt
COV_LIMIT := 90
COV_COMMA := ,
COV_EMPTY :=
COV_SPACE := $(COV_EMPTY) $(COV_EMPTY)

# Verilate without building, then compile the model with a make under this
# one, so that every compile job takes a job slot of the calling make
COV_VL_FLAGS := $(subst --binary,--cc --exe --main,$(subst -j $(VL_JOBS),,$(VL_FLAGS))) \
  $(VL_COVERAGE_FLAGS)

# Compiler options for the generated C++, from the optimization level of the
# fast-path code. Setup code is not optimized.
cov_cxx_flags = OPT_FAST=$(1) OPT_SLOW=-O0 OPT_GLOBAL=-O1

# Top-level builds as name:slices:sets:ways:cores:groups:level. Verilator
# joins the C++ of a model into as many files as the groups field gives, and
# the level is the optimization of its fast-path code. Each slice instance
# gets its own copy of the slice code, so the eight-slice model has about
# six times the C++ of the one-slice model. It is split into many groups to
# compile in parallel, and left unoptimized, which compiles four times
# faster than -O1 and suits its short runs.
COV_TOP_SIZES := \
  top-1x64x8x4:1:64:8:4:8:-O1 \
  top-2x64x8x4:2:64:8:4:12:-O1 \
  top-8x64x16x16:8:64:16:16:40:-O0
COV_TOP ?= top-8x64x16x16 top-1x64x8x4 top-2x64x8x4
COV_TOP_BUILDS := $(foreach n,$(COV_TOP),$(filter $(n):%,$(COV_TOP_SIZES)))

# Builds that run every test of their own size, apart from the known failures
COV_TOP_ALL := top-1x64x8x4 top-2x64x8x4

# Other runs, as target:build:plusargs with plusargs joined by commas. Each
# reaches a cover point or a line that the tests of the builds above do not,
# or runs the eight-slice build at 16 ways and 16 cores, and each was seen to
# pass at its new size in the simulator. The eight-slice build runs one short
# test, because every line, branch and cover point that its random test
# reached (3,000 cycles, 4 minutes) was reached on the smaller builds too.
COV_TOP_MOVED := \
  tb-smoke-s8:top-8x64x16x16: \
  tb-random-s1:top-1x64x8x4: \
  tb-mnt-flush-cycles:top-1x64x8x4: \
  tb-apb:top-2x64x8x4: \
  tb-backpressure:top-2x64x8x4: \
  tb-mask-shrink:top-2x64x8x4: \
  tb-mem-error:top-2x64x8x4: \
  tb-narrow-random:top-2x64x8x4: \
  tb-stash-one-way:top-2x64x8x4: \
  tb-stash-random-s2:top-2x64x8x4:

# Unit builds as name:filelist:top:groups:level:parameters, parameters joined
# by commas. The data array and escape-point testbenches hold the unit cover
# points, and the random runs of the replacement engine testbench reach every
# release-draw bin of its checker. The other unit testbenches are left out
# (they still run in make test), because the top-level runs reach all their
# lines and all but three of their branches:
# a data-out branch (fab-dout) and two stash branches (stash). The tracker
# directed testbench has one 22 MB function, which compiles for over 15
# minutes. The data array build is left unoptimized, because it then compiles
# in a third of the time of -O1 and its ten runs take about 2 s each.
COV_UNIT_BUILDS := \
  data:dv/unit/data/data.f:tb_kl_data:4:-O0: \
  lib-ram-masked:dv/unit/lib/lib.f:tb_kl_lib_ram:2:-O1:-GMASKED=1,-GDEPTH=512,-GWIDTH=880 \
  sregs:dv/unit/regs/regs.f:tb_kl_sregs:2:-O1: \
  repl-w16:dv/unit/repl/repl.f:tb_kl_repl:1:-O1: \
  repl-w8:dv/unit/repl/repl.f:tb_kl_repl:1:-O1:-GNUM_WAYS=8 \
  repl-epoch-w16:dv/unit/repl/repl_epoch.f:tb_kl_repl_epoch:1:-O1: \
  repl-epoch-w8:dv/unit/repl/repl_epoch.f:tb_kl_repl_epoch:1:-O1:-GNUM_WAYS=8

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
  data-atomic:data:10:+TEST=atomic \
  data-atomic-ue:data:11:+TEST=atomic-ue \
  lib-ram-masked:lib-ram-masked:43: \
  sregs-default:sregs:11: \
  repl-random-w16:repl-w16:1:+TEST=random \
  repl-random-w8:repl-w8:2:+TEST=random \
  repl-epoch-w16:repl-epoch-w16:21: \
  repl-epoch-w8:repl-epoch-w8:22:

# Top-level tests whose Verilator run is left out of the coverage set, each
# on a line of its own as "COV_LEFT_OUT += target # reason". Their simulator
# runs still gate make test, and the coverage log names each with its reason.
COV_LEFT_OUT :=

cov_field = $(word $(2),$(subst :, ,$(1)))
cov_list = $(subst $(COV_COMMA),$(COV_SPACE),$(1))
cov_join = $(subst $(COV_SPACE),:,$(1))

# Top-level runs from the test tables, each on its moved build or on the
# build of its own size
cov_test_size = $(call cov_join,$(wordlist 3,6,$(subst :, ,$(1))))
cov_build_size = $(call cov_join,$(wordlist 2,5,$(subst :, ,$(1))))
cov_build_for = $(firstword $(foreach b,$(filter $(addsuffix :%,$(COV_TOP_ALL)),$(COV_TOP_BUILDS)), \
  $(if $(filter $(1),$(call cov_build_size,$(b))),$(call cov_field,$(b),1))))
cov_moved = $(filter $(call cov_field,$(1),1):%,$(COV_TOP_MOVED))
cov_moved_to = $(filter $(COV_TOP),$(call cov_field,$(call cov_moved,$(1)),2))
cov_moved_args = $(word 3,$(subst :, ,$(call cov_moved,$(1))))
cov_top_build = $(if $(call cov_moved,$(1)),$(call cov_moved_to,$(1)),$(call cov_build_for,$(call cov_test_size,$(1))))
cov_top_run = $(if $(call cov_top_build,$(1)), \
  $(call cov_field,$(1),1):$(call cov_top_build,$(1)):$(call cov_field,$(1),7):+TEST=$(call cov_field,$(1),2)$(if \
  $(call cov_moved_args,$(1)),$(COV_COMMA)$(call cov_moved_args,$(1))))
COV_TOP_TESTS := $(TB_TESTS) $(STASH_TB_TESTS) $(MNT_TESTS) $(AT_TESTS) $(AT_REFETCH_TESTS) \
  $(AT_GAP_TESTS) $(MBW_PERF_TESTS)
cov_left_out = $(filter $(call cov_field,$(1),1),$(KNOWN_FAIL_TARGETS) $(COV_LEFT_OUT))
COV_TOP_RUNS := $(strip $(foreach t,$(COV_TOP_TESTS), \
  $(if $(call cov_left_out,$(t)),,$(call cov_top_run,$(t)))))

# Runs that a build of the coverage set would take but that are left out
COV_LEFT_OUT_RUNS := $(strip $(foreach t,$(COV_TOP_TESTS), \
  $(if $(call cov_left_out,$(t)),$(if $(call cov_top_run,$(t)),$(call cov_field,$(t),1)))))

# Name every run left out and its reason. A run of COV_LEFT_OUT without a
# comment beside its entry fails the target.
cov_name_left_out = for run in $(COV_LEFT_OUT_RUNS); do \
  case " $(KNOWN_FAIL_TARGETS) " in *" $$run "*) \
    echo "[coverage] left out: $$run, a known failure (KNOWN_FAIL_TARGETS)"; continue;; esac; \
  reason=$$(sed -nE "s/^COV_LEFT_OUT \+= $$run +\# *(.+)$$/\1/p" dv/coverage/rules.mk); \
  [ -n "$$reason" ] || { echo "[coverage] $$run is left out without a reason beside it"; exit 1; }; \
  echo "[coverage] left out: $$run, $$reason"; \
  done

# Long runs start first, as soon as their build is done
COV_LONG_RUNS := tb-stash-reset tb-stash-random-s1 tb-backpressure tb-reset-mid tb-mem-error \
  tb-random-s1 tb-stash-random-s2 tb-narrow-random tb-epoch-leader

COV_RUNS := $(foreach n,$(COV_LONG_RUNS),$(filter $(n):%,$(COV_TOP_RUNS))) \
  $(filter-out $(addsuffix :%,$(COV_LONG_RUNS)),$(COV_TOP_RUNS)) $(COV_UNIT_RUNS)
COV_RUN_NAMES := $(foreach r,$(COV_RUNS),$(call cov_field,$(r),1))

# A build is made again only when a source, the exclusions or these rules
# are newer than its binary
COV_SOURCES := $(shell find rtl dv -type f \( -name '*.v' -o -name '*.vh' -o -name '*.sv' \
  -o -name '*.svh' -o -name '*.f' \)) $(COV_CONFIG) dv/coverage/rules.mk tools/tools.mk

# Build one testbench with coverage:
# $(call cov_build,NAME,FILELIST,TOP,GROUPS,LEVEL,PARAMS)
define cov_build
@$(call need_tool,$(VERILATOR)); \
mkdir -p $(COV_DIR)/build/$(1); \
rm -f $(COV_DIR)/build/$(1)/obj/V$(3); \
echo "[coverage] verilating $(1): $(3) $(6)"; \
start=$$(date +%s); \
cd $(COV_DIR)/build/$(1) && $(VERILATOR) $(COV_VL_FLAGS) --output-groups $(4) $(ROOT)/$(COV_CONFIG) \
  $(call list_opts,$(2)) --top-module $(3) -Mdir obj $(6) > build.log 2>&1 \
  || { echo "[coverage] $(1): verilation failed, see $(COV_DIR)/build/$(1)/build.log"; \
  grep -m 20 '%Error' build.log; exit 1; }; \
echo "[coverage] compiling $(1) after $$(( $$(date +%s) - start )) s of verilation"; \
$(MAKE) --no-print-directory -C obj -f V$(3).mk $(call cov_cxx_flags,$(5)) V$(3) >> build.log 2>&1 \
  || { echo "[coverage] $(1): compile failed, see $(COV_DIR)/build/$(1)/build.log"; \
  grep -m 20 -E 'error|Error' build.log; exit 1; }; \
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

COV_BUILD_TARGETS := $(foreach b,$(COV_TOP_BUILDS) $(COV_UNIT_BUILDS),cov-build-$(call cov_field,$(b),1))
COV_RUN_TARGETS := $(addprefix cov-run-,$(COV_RUN_NAMES))

.PHONY: coverage coverage-report $(COV_BUILD_TARGETS) $(COV_RUN_TARGETS)

cov_binary = $(COV_DIR)/build/$(1)/obj/V$(2)

$(foreach b,$(COV_UNIT_BUILDS),$(eval cov-build-$(call cov_field,$(b),1): \
  $(call cov_binary,$(call cov_field,$(b),1),$(call cov_field,$(b),3))))
$(foreach b,$(COV_UNIT_BUILDS),$(eval $(call cov_binary,$(call cov_field,$(b),1),$(call cov_field,$(b),3)): $(COV_SOURCES) ; \
  $$(call cov_build,$(call cov_field,$(b),1),$(call cov_field,$(b),2),$(call cov_field,$(b),3),$(call cov_field,$(b),4),$(call cov_field,$(b),5),$(call cov_list,$(call cov_field,$(b),6)))))

$(foreach b,$(COV_TOP_BUILDS),$(eval cov-build-$(call cov_field,$(b),1): $(call cov_binary,$(call cov_field,$(b),1),kl_tb)))
$(foreach b,$(COV_TOP_BUILDS),$(eval $(call cov_binary,$(call cov_field,$(b),1),kl_tb): $(COV_SOURCES) ; \
  $$(call cov_build,$(call cov_field,$(b),1),$(TB_LIST),kl_tb,$(call cov_field,$(b),6),$(call cov_field,$(b),7),$(call tb_size,$(call cov_field,$(b),2),$(call cov_field,$(b),3),$(call cov_field,$(b),4),$(call cov_field,$(b),5)))))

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

# The largest build goes first, so that its compile overlaps the others,
# and then each run, which pulls in its own build
COV_FIRST_BUILD := cov-build-$(firstword $(COV_TOP))

coverage:
	@$(call need_tool,$(VERILATOR)); $(call need_tool,$(VL_COVERAGE)); $(call need_tool,$(LCOV))
	@$(cov_check_exclusions) || { echo "[coverage] every exclusion needs a reason"; exit 1; }
	@$(cov_check_ranges)
	@rm -rf $(COV_DIR)/run; mkdir -p $(COV_DIR)
	@echo "[coverage] $(words $(COV_BUILD_TARGETS)) builds, $(words $(COV_RUNS)) runs"
	@$(cov_name_left_out)
	@start=$$(date +%s); status=0; \
	$(MAKE) --no-print-directory -k $(COV_FIRST_BUILD) $(COV_RUN_TARGETS) || status=1; \
	echo "[coverage] builds and runs took $$(( $$(date +%s) - start )) s"; \
	passed=""; failed=""; \
	for run in $(COV_RUN_NAMES); do \
	  if [ -f $(COV_DIR)/run/$$run/passed ]; then passed="$$passed $$run"; else failed="$$failed $$run"; fi; \
	done; \
	[ -n "$$passed" ] && { VL_COVERAGE=$(VL_COVERAGE) LCOV=$(LCOV) dv/coverage/report.sh $(COV_DIR) $(COV_LIMIT) $$passed || status=1; }; \
	$(call took,coverage); \
	if [ -n "$$failed" ] || [ $$status -ne 0 ]; then \
	  echo "[coverage] FAIL$${failed:+: these runs did not pass, so their data is left out:$$failed}"; exit 1; \
	fi

# Merge and report the data of the last runs again
coverage-report:
	@VL_COVERAGE=$(VL_COVERAGE) LCOV=$(LCOV) dv/coverage/report.sh $(COV_DIR) $(COV_LIMIT) $(COV_RUN_NAMES)
