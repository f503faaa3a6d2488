# Simulator, synthesis and lint tools

# Tool commands
SIM ?= poppy
SYNTH ?= gatesyn
PNR ?= laypnr
EQUIV ?= eqcheck
VERILATOR ?= verilator
VL_COVERAGE ?= verilator_coverage
LCOV ?= lcov
SLANG ?= slang
FORMAT ?= verible-verilog-format

ROOT := $(CURDIR)
BUILD ?= build
RESULTS := $(BUILD)/results.txt
RESULT_DIR := $(BUILD)/results

# Macro models, added to every simulation and lint run
LIB_SIM_F := rtl/kl_lib_sim.f
INCDIRS := rtl/include

# Simulator options
SIM_THREADS ?= 1
SIM_FLAGS ?= --timescale 1ns/1ps --threads $(SIM_THREADS) --build-threads 2

# Compiled testbenches, one for each set of compile options. The simulator
# checks the sources against a kept build and compiles again when they
# differ, so the folder must not be shared between source trees.
SIM_CACHE = $(abspath $(BUILD))/sim-cache
SIM_CACHE_FLAGS = --cache $(SIM_CACHE)

# Random start state for the named module (two-state run)
sim_random_init = --two-state=random:$(2) --two-state-module $(1)

# Verilator simulation options
VL_JOBS ?= 2
VL_FLAGS ?= --binary --timing --assert -j $(VL_JOBS) --timescale 1ns/1ps \
  -Wno-fatal -Wno-lint -Wno-style -O2 --x-assign unique --x-initial unique
VL_COVERAGE_FLAGS := --coverage-line --coverage-user
# C++ optimization of the vl_run builds. Most of their runs take seconds,
# and a compile without optimization takes half the time. Set it empty for
# long runs.
VL_BUILD_OPT ?= OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0
VL_RUN_FLAGS ?= +verilator+rand+reset+2

# Lint options
VL_LINT_FLAGS ?= --lint-only -Wall --timescale 1ns/1ps
SLANG_FLAGS ?= --timescale 1ns/1ps --error-limit 50

# Elaboration check options
ELAB_FLAGS ?= --rules chip --no-latches

# Fail the recipe when a command is missing
need_tool = command -v $(1) >/dev/null 2>&1 || { echo "[tools] $(1) not found on PATH" >&2; exit 1; }

# Option list from file lists and include folders
list_opts = $(foreach f,$(LIB_SIM_F) $(1),-F $(ROOT)/$(f)) \
  $(foreach d,$(INCDIRS),+incdir+$(ROOT)/$(d))

# Plusargs go to the run, everything else to the compile
run_args = $(filter-out +define+% +incdir+%,$(filter +%,$(1)))
compile_args = $(filter-out $(call run_args,$(1)),$(1))

# Judge a log and record the result: $(1) name, $(2) log, $(3) tool exit code
define judge_log
if [ $(3) -eq 0 ] && grep -q 'TEST PASSED' $(2) \
  && ! grep -Eq 'TEST FAILED|\b(Error|ERROR|FATAL|Fatal)\b' $(2); then \
  echo "PASS $(1)" >> $(RESULTS); touch $(RESULT_DIR)/$@.pass; \
  echo "[test] PASS $(1)"; \
else \
  echo "FAIL $(1)" >> $(RESULTS); touch $(RESULT_DIR)/$@.fail; \
  echo "[test] FAIL $(1) (exit $(3), log $(2))"; \
  grep -E 'TEST FAILED|\b(Error|ERROR|FATAL|Fatal)\b' $(2) | head -n 20; \
  exit 1; \
fi
endef

# Simulate a testbench: $(call sim_run,NAME,FILELIST,TOP,SEED,EXTRA)
define sim_run
@$(call need_tool,$(SIM)); \
mkdir -p $(BUILD)/sim/$(1) $(RESULT_DIR); \
echo "[sim] $(1): $(3) seed $(4)"; \
cd $(BUILD)/sim/$(1) && { $(SIM) sim $(SIM_FLAGS) $(SIM_CACHE_FLAGS) $(call list_opts,$(2)) \
  --top $(3) --seed $(4) $(5) > run.log 2>&1; rc=$$?; }; \
cd $(ROOT) && $(call judge_log,$(1),$(BUILD)/sim/$(1)/run.log,$$rc)
endef

# Compile errors and refused options of the simulator
SIM_BUILD_ERROR = ^[^ ]+:[0-9]+: error:|^$(SIM): error:

# Compile a testbench into the cache ahead of its runs:
# $(call sim_build,NAME,FILELIST,TOP,EXTRA)
# EXTRA holds the parameters of the runs that share the build, and a plusarg
# that ends the testbench at once. Options other than plusargs and the seed
# must be those of the runs, or they get a build of their own. Only a
# compile error fails the target; the run itself is not judged.
define sim_build
@$(call need_tool,$(SIM)); \
mkdir -p $(BUILD)/sim/$(1); \
echo "[sim] $(1): compiling $(3) $(filter -G%,$(4))"; \
start=$$(date +%s); \
cd $(BUILD)/sim/$(1) && { $(SIM) sim $(SIM_FLAGS) $(SIM_CACHE_FLAGS) $(call list_opts,$(2)) \
  --top $(3) --seed 1 $(4) > build.log 2>&1; }; \
cd $(ROOT); \
if grep -Eq '$(SIM_BUILD_ERROR)' $(BUILD)/sim/$(1)/build.log; then \
  echo "[sim] $(1): build failed, see $(BUILD)/sim/$(1)/build.log"; \
  grep -E '$(SIM_BUILD_ERROR)' $(BUILD)/sim/$(1)/build.log | head -n 20; exit 1; \
fi; \
echo "[sim] $(1): compiled in $$(( $$(date +%s) - start )) s"
endef

# Same testbench in Verilator: $(call vl_run,NAME,FILELIST,TOP,SEED,EXTRA)
define vl_run
@$(call need_tool,$(VERILATOR)); \
mkdir -p $(BUILD)/vl/$(1) $(RESULT_DIR); \
echo "[vl] $(1): building $(3)"; \
cd $(BUILD)/vl/$(1) && { $(VERILATOR) $(VL_FLAGS) $(if $(COVERAGE),$(VL_COVERAGE_FLAGS)) \
  $(if $(VL_BUILD_OPT),-MAKEFLAGS "$(VL_BUILD_OPT)") $(call list_opts,$(2)) --top-module $(3) -Mdir obj $(call compile_args,$(5)) \
  > build.log 2>&1 || { echo "[vl] $(1): build failed, see $(BUILD)/vl/$(1)/build.log"; \
  grep -E '%Error' build.log | head -n 20; false; }; } \
  && { echo "[vl] $(1): running seed $(4)"; \
  ./obj/V$(3) +verilator+seed+$(4) $(VL_RUN_FLAGS) $(call run_args,$(5)) > run.log 2>&1; rc=$$?; } \
  || rc=1; \
cd $(ROOT) && $(call judge_log,$(1),$(BUILD)/vl/$(1)/run.log,$$rc)
endef

# Verilator -Wall and slang on one build: $(call lint_run,NAME,FILELIST,TOP,PARAMS)
# Paths stay relative so that the waiver file patterns match.
lint_opts = $(foreach f,$(LIB_SIM_F) $(1),-F $(f)) $(foreach d,$(INCDIRS),+incdir+$(d))

define lint_run
@$(call need_tool,$(VERILATOR)); $(call need_tool,$(SLANG)); \
mkdir -p $(BUILD)/lint/$(1); \
echo "[lint] $(1): verilator on $(3) $(4)"; \
$(VERILATOR) $(VL_LINT_FLAGS) rtl/lint_waivers.vlt $(call lint_opts,$(2)) \
  --top-module $(3) $(4) > $(BUILD)/lint/$(1)/verilator.log 2>&1 \
  || { cat $(BUILD)/lint/$(1)/verilator.log; echo "[lint] $(1): verilator failed"; exit 1; }; \
echo "[lint] $(1): slang on $(3)"; \
$(SLANG) $(SLANG_FLAGS) $(call lint_opts,$(2)) --top $(3) $(4) \
  > $(BUILD)/lint/$(1)/slang.log 2>&1 \
  || { cat $(BUILD)/lint/$(1)/slang.log; echo "[lint] $(1): slang failed"; exit 1; }; \
if grep -q 'warning:' $(BUILD)/lint/$(1)/slang.log; then \
  cat $(BUILD)/lint/$(1)/slang.log; echo "[lint] $(1): slang warnings"; exit 1; fi; \
echo "[lint] $(1): clean"
endef

# Synthesis elaboration check: $(call elab_run,NAME,FILELIST,TOP,PARAMS)
define elab_run
@$(call need_tool,$(SYNTH)); \
mkdir -p $(BUILD)/elab/$(1); \
echo "[elab] $(1): $(3) $(4)"; \
$(SYNTH) lint --top $(3) $(ELAB_FLAGS) $(foreach m,$(wildcard rtl/lib/sim/*.v),--ours $(m)) \
  $(foreach d,$(INCDIRS),+incdir+$(d)) $(foreach f,$(2),-F $(f)) $(subst -G,-G ,$(4)) \
  > $(BUILD)/elab/$(1)/elab.log 2>&1 \
  || { cat $(BUILD)/elab/$(1)/elab.log; echo "[elab] $(1): refused"; exit 1; }; \
echo "[elab] $(1): clean"
endef

# Layout
include tools/pnr.mk

# Tools that lint, test and elab need
TOOLS_NEEDED := $(SIM) $(SYNTH) $(VERILATOR) $(SLANG)

.PHONY: check-tools
check-tools:
	@missing=0; for t in $(TOOLS_NEEDED); do \
	  if command -v $$t >/dev/null 2>&1; then echo "[tools] $$t: $$(command -v $$t)"; \
	  else echo "[tools] required tool $$t is not on PATH" >&2; missing=1; fi; \
	done; [ $$missing -eq 0 ]

# Run a testbench that must be stopped by a checker:
# $(call sim_run_fail,NAME,FILELIST,TOP,SEED,EXTRA,PATTERN)
define sim_run_fail
@$(call need_tool,$(SIM)); \
mkdir -p $(BUILD)/sim/$(1) $(RESULT_DIR); \
echo "[sim] $(1): $(3) seed $(4), expecting '$(6)'"; \
cd $(BUILD)/sim/$(1) && { $(SIM) sim $(SIM_FLAGS) $(SIM_CACHE_FLAGS) $(call list_opts,$(2)) \
  --top $(3) --seed $(4) $(5) > run.log 2>&1; rc=$$?; }; \
cd $(ROOT); \
if [ $$rc -ne 0 ] && grep -q '$(6)' $(BUILD)/sim/$(1)/run.log; then \
  echo "PASS $(1)" >> $(RESULTS); touch $(RESULT_DIR)/$@.pass; \
  echo "[test] PASS $(1) (checker fired as expected)"; \
else \
  echo "FAIL $(1)" >> $(RESULTS); touch $(RESULT_DIR)/$@.fail; \
  echo "[test] FAIL $(1) (exit $$rc, expected '$(6)' in $(BUILD)/sim/$(1)/run.log)"; \
  exit 1; \
fi
endef

# ASAP7 slow-corner cells and the macros that the RAM wrappers use
ASAP7_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_VT ?= RVT
SYNTH_CELL_LIBS = $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_, \
  AO_$(SYNTH_VT)_SS_nldm_211120.lib.gz INVBUF_$(SYNTH_VT)_SS_nldm_220122.lib.gz \
  OA_$(SYNTH_VT)_SS_nldm_211120.lib.gz SEQ_$(SYNTH_VT)_SS_nldm_220123.lib \
  SIMPLE_$(SYNTH_VT)_SS_nldm_211120.lib.gz)
SYNTH_MACRO_LIBS = $(foreach m,$(basename $(notdir $(wildcard rtl/lib/sim/*.v))),$(ASAP7_LIB_DIR)/$(m).lib)
SYNTH_DONT_USE ?= *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_THREADS ?= 2

# Synthesize and time one build: $(call synth_run,NAME,FILELIST,TOP,PARAMS,SDC)
# The macro libraries go last because the first library sets the units. The
# script writes the netlist and the timing reports into build/synth/NAME, and
# the worst paths of each instance named in SYNTH_REPORT_UNITS into units.txt.
# The run passes only when the layout estimate (FLOW-040) meets the clock and
# the netlist report has no failing endpoint. The estimate alone can pass a
# netlist whose wide nets, such as macro address pins, miss the clock.
SYNTH_PATHS ?= 10
SYNTH_REPORT_UNITS ?=

define synth_run
@$(call need_tool,$(SYNTH)); \
[ -n "$(FLOW_HOME)" ] || { echo "[synth] FLOW_HOME is not set, the ASAP7 platform is needed"; exit 1; }; \
mkdir -p $(BUILD)/synth/$(1); \
echo "[synth] $(1): $(3) $(4), log in $(BUILD)/synth/$(1)/synth.log"; \
start=$$(date +%s); \
$(SYNTH) tools/synth.tcl -top $(3) -out $(BUILD)/synth/$(1) -sdc $(5) \
  -threads $(SYNTH_THREADS) -paths $(SYNTH_PATHS) \
  $(foreach u,$(SYNTH_REPORT_UNITS),-unit $(u)) \
  $(foreach l,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS),-lib $(l)) \
  $(foreach p,$(SYNTH_DONT_USE),-dont_use '$(p)') \
  $(foreach d,$(INCDIRS),-incdir $(d)) $(foreach f,$(2),-filelist $(f)) \
  $(foreach p,$(4),-param $(patsubst -G%,%,$(p))) \
  > $(BUILD)/synth/$(1)/synth.log 2>&1 \
  || { tail -n 20 $(BUILD)/synth/$(1)/synth.log; echo "[synth] $(1): failed"; exit 1; }; \
echo "[synth] $(1): finished in $$(( $$(date +%s) - start )) s"; \
sh tools/synth_check.sh $(1) $(BUILD)/synth/$(1) $(SYNTH_REPORT_UNITS)
endef

# Netlist simulation and equivalence
include tools/gate.mk
include tools/equiv.mk
