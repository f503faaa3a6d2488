# Kithara-LLC build and test

SHELL := /bin/bash
.DEFAULT_GOAL := help

include tools/tools.mk

TEST_TARGETS :=
VL_TEST_TARGETS :=
MODEL_TARGETS :=
# Tests that fail on a listed known issue: they run, and their failure does
# not fail the suite
KNOWN_FAIL_TARGETS :=
# Tests that run longest, longest first. They start ahead of the others, so
# that the last jobs to end are short ones.
TEST_LONG_TARGETS :=
# Simulator builds that tests take as order-only prerequisites. make test
# compiles them all first, because make starts a test whose prerequisite
# has just finished only after every later test it can start, which would
# leave the long tests to the end.
TEST_BUILD_TARGETS :=

# Shipped builds as name:slices:sets:ways:cores
BUILDS := default:8:2048:16:16 \
  s1:1:64:8:4 \
  s2:2:128:16:8 \
  s4:4:256:8:16

build_name = $(word 1,$(subst :, ,$(1)))
build_params = $(addprefix -G,$(join NUM_SLICES= NUM_SETS= NUM_WAYS= NUM_CORES=,$(wordlist 2,5,$(subst :, ,$(1)))))

# Print the time since the recipe of the target began: $(call took,NAME).
# Make expands every line of a recipe before it runs the first, so the
# start time is read then.
took = echo "[$(1)] took $$(( $$(date +%s) - $(shell date +%s) )) s"

# Test fragments
-include $(sort $(wildcard dv/unit/*/rules.mk dv/tests/rules.mk dv/protocol/rules.mk dv/mutants/rules.mk dv/formal/rules.mk))

# Layout of the slice units
-include pnr/rules.mk

# Coverage runs, which read the test tables above
include dv/coverage/rules.mk

# Netlist simulation and equivalence, outside CI
include dv/gate/rules.mk
include syn/equiv.mk

LIB_MODULES := $(sort $(basename $(notdir $(wildcard rtl/lib/kl_lib_*.v))))
HAVE_LLC := $(wildcard rtl/top/kl_llc.v)
HAVE_SLICE := $(wildcard rtl/slice/kl_slice.v)

.PHONY: help lint test vl elab model formal coverage synth synth-slice synth-units synth-stash clean filelists $(TEST_TARGETS) $(VL_TEST_TARGETS) $(MODEL_TARGETS)

help:
	@echo "Targets: lint test vl elab model formal coverage mutants synth synth-slice synth-units synth-stash pnr pnr-UNIT clean filelists"

# Library modules on their own, at default parameters
LIB_LINT_TARGETS := $(foreach m,$(LIB_MODULES),lint-$(m))
LIB_ELAB_TARGETS := $(foreach m,$(LIB_MODULES),elab-$(m))
$(foreach m,$(LIB_MODULES),$(eval lint-$(m): ; $$(call lint_run,$(m),rtl/kl_lib.f,$(m),)))
$(foreach m,$(LIB_MODULES),$(eval elab-$(m): ; $$(call elab_run,$(m),rtl/kl_lib.f,$(m),)))

# Shipped builds of the slice and of the top level
$(foreach b,$(BUILDS),$(eval lint-slice-$(call build_name,$(b)): ; \
  $$(call lint_run,slice-$(call build_name,$(b)),rtl/kl_slice.f,kl_slice,$(call build_params,$(b)))))
$(foreach b,$(BUILDS),$(eval elab-slice-$(call build_name,$(b)): ; \
  $$(call elab_run,slice-$(call build_name,$(b)),rtl/kl_slice.f,kl_slice,$(call build_params,$(b)))))
$(foreach b,$(BUILDS),$(eval lint-llc-$(call build_name,$(b)): ; \
  $$(call lint_run,llc-$(call build_name,$(b)),rtl/kl_llc.f,kl_llc,$(call build_params,$(b)))))
$(foreach b,$(BUILDS),$(eval elab-llc-$(call build_name,$(b)): ; \
  $$(call elab_run,llc-$(call build_name,$(b)),rtl/kl_llc.f,kl_llc,$(call build_params,$(b)))))

# Lint and elaborate the top level once it exists, else what exists so far.
# The shipped builds go first, the largest first, because their lint takes
# longest.
ifneq ($(HAVE_LLC),)
LINT_TARGETS := $(foreach b,$(BUILDS),lint-llc-$(call build_name,$(b))) $(LIB_LINT_TARGETS)
ELAB_TARGETS := $(foreach b,$(BUILDS),elab-llc-$(call build_name,$(b))) $(LIB_ELAB_TARGETS)
else
LINT_TARGETS := $(LIB_LINT_TARGETS)
ELAB_TARGETS := $(LIB_ELAB_TARGETS)
ifneq ($(HAVE_SLICE),)
LINT_TARGETS += $(foreach b,$(BUILDS),lint-slice-$(call build_name,$(b)))
ELAB_TARGETS += $(foreach b,$(BUILDS),elab-slice-$(call build_name,$(b)))
endif
endif

.PHONY: $(LIB_LINT_TARGETS) $(LIB_ELAB_TARGETS) $(LINT_TARGETS) $(ELAB_TARGETS)

lint-lib: $(LIB_LINT_TARGETS)

elab-lib: $(LIB_ELAB_TARGETS)

lint:
	@$(if $(HAVE_LLC),,echo "[lint] no kl_llc yet, linting the library$(if $(HAVE_SLICE), and kl_slice)")
	@$(MAKE) --no-print-directory $(LINT_TARGETS)
	@$(call took,lint)

elab:
	@$(if $(HAVE_LLC),,echo "[elab] no kl_llc yet, elaborating the library$(if $(HAVE_SLICE), and kl_slice)")
	@$(MAKE) --no-print-directory $(ELAB_TARGETS)
	@$(call took,elab)

# Run every test target, then count targets that passed
test:
	@rm -rf $(RESULTS) $(RESULT_DIR); mkdir -p $(RESULT_DIR); touch $(RESULTS)
	@$(if $(strip $(TEST_TARGETS)),,echo "[test] no test targets defined"; exit 1)
	@$(if $(TEST_BUILD_TARGETS),$(MAKE) --no-print-directory -k $(TEST_BUILD_TARGETS) || true)
	@$(MAKE) --no-print-directory -k $(addprefix -o ,$(TEST_BUILD_TARGETS)) \
	  $(foreach t,$(TEST_LONG_TARGETS),$(filter $(t),$(TEST_TARGETS))) \
	  $(filter-out $(TEST_LONG_TARGETS),$(TEST_TARGETS)) || true
	@pass=0; fail=0; known=0; \
	for t in $(TEST_TARGETS); do \
	  if [ -f $(RESULT_DIR)/$$t.pass ] && [ ! -f $(RESULT_DIR)/$$t.fail ]; then \
	    pass=$$((pass + 1)); \
	    case " $(KNOWN_FAIL_TARGETS) " in *" $$t "*) \
	      echo "[test] known issue now passes: $$t (take it off KNOWN_FAIL_TARGETS)";; esac; \
	  else \
	    case " $(KNOWN_FAIL_TARGETS) " in \
	      *" $$t "*) known=$$((known + 1)); echo "[test] known issue, still failing: $$t";; \
	      *) fail=$$((fail + 1)); echo "[test] failed: $$t";; \
	    esac; \
	  fi; \
	done; \
	echo "[test] $$known known issues still failing, listed in the README"; \
	$(call took,test); \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

# Same testbenches in Verilator
vl:
	@$(if $(strip $(VL_TEST_TARGETS)),,echo "[vl] no Verilator targets defined"; exit 1)
	@$(MAKE) --no-print-directory $(VL_TEST_TARGETS)

model:
	@$(if $(strip $(MODEL_TARGETS)),,echo "[model] no model targets defined"; exit 1)
	@$(MAKE) --no-print-directory $(MODEL_TARGETS)

# Synthesize and time the full-size design, with the top-level units reported
# on their own
SYNTH_SDC := syn/kl.sdc

synth: SYNTH_REPORT_UNITS := u_fab u_regs u_mnt u_stash
synth:
	$(call synth_run,llc-default,rtl/kl_llc.f,kl_llc,$(call build_params,$(firstword $(BUILDS))),$(SYNTH_SDC))

# One slice at the layout size, for per-unit timing
SLICE_BUILD := slice:8:256:16:16
SLICE_SDC := syn/kl_slice.sdc

synth-slice:
	$(call synth_run,slice-256,rtl/kl_slice.f,kl_slice,$(call build_params,$(SLICE_BUILD)),$(SLICE_SDC))

# Slice units on their own at the same size, free of paths in other units
SYNTH_UNITS := kl_ingress kl_pipe kl_qos kl_evb kl_axim kl_dout

synth-units:
	@$(MAKE) --no-print-directory -k $(addprefix synth-unit-,$(SYNTH_UNITS))

synth-unit-%:
	$(call synth_run,unit-$*,rtl/kl_slice.f,$*,$(call build_params,$(SLICE_BUILD)),$(SLICE_SDC))

# The stash unit at full size, against its own port budgets
synth-stash:
	$(call synth_run,stash,rtl/kl_llc.f,kl_stash,$(call build_params,$(firstword $(BUILDS))),syn/kl_stash.sdc)

# Regenerate the RTL file lists from the source folders
filelists:
	@{ echo "+incdir+include"; ls rtl/lib/kl_lib_*.v | sort | sed 's|^rtl/||'; } > rtl/kl_lib.f
	@ls rtl/lib/sim/*.v 2>/dev/null | sort | sed 's|^rtl/||' > rtl/kl_lib_sim.f
	@{ echo "-F kl_lib.f"; ls rtl/slice/*.v 2>/dev/null | sort | sed 's|^rtl/||'; } > rtl/kl_slice.f
	@{ echo "-F kl_slice.f"; ls rtl/top/*.v 2>/dev/null | sort | sed 's|^rtl/||'; } > rtl/kl_llc.f
	@echo "[filelists] rtl/kl_lib.f rtl/kl_lib_sim.f rtl/kl_slice.f rtl/kl_llc.f written"

clean:
	rm -rf $(BUILD)
