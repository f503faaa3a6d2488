# Netlist runs of the smallest build, outside CI

GATE_PARAMS := $(call build_params,$(filter s1:%,$(BUILDS)))
GATE_NETLIST := $(BUILD)/synth/gate-s1/kl_llc.v
GATE_LIST := dv/gate/kl_gate.f
GATE_RTL := $(wildcard rtl/include/*.vh rtl/lib/*.v rtl/slice/*.v rtl/top/*.v)

# Units whose ports the slice probes read stay whole in the netlist
GATE_KEEP := kl_ingress kl_pipe kl_trk

GATE_ARGS = $(GATE_PARAMS) +define+KL_GATE $(call gate_sim_opts,$(GATE_NETLIST))

.PHONY: gate gate-netlist gate-smoke gate-random gate-stash gate-apb gate-xprop-fail \
  gate-xprop-data-fail gate-payloads

gate-netlist: $(GATE_NETLIST)

$(GATE_NETLIST): $(GATE_RTL)
	$(call gate_synth_run,gate-s1,rtl/kl_llc.f,kl_llc,$(GATE_PARAMS),$(SYNTH_SDC),$(GATE_KEEP))

# Smoke test on the netlist from X, with the control outputs checked
gate-smoke: $(GATE_NETLIST)
	@$(gate_need_models)
	$(call sim_run,$@,$(GATE_LIST),kl_tb,1,$(GATE_ARGS) +TEST=smoke)

# Random traffic from every core, with victims, snoops and write-backs
gate-random: $(GATE_NETLIST)
	@$(gate_need_models)
	$(call sim_run,$@,$(GATE_LIST),kl_tb,7,$(GATE_ARGS) +TEST=random)

# Device writes and reads on the stash port beside random core traffic
gate-stash: $(GATE_NETLIST)
	@$(gate_need_models)
	$(call sim_run,$@,$(GATE_LIST),kl_tb,111,$(GATE_ARGS) +TEST=stash_random)

# Register reads and writes over APB
gate-apb: $(GATE_NETLIST)
	@$(gate_need_models)
	$(call sim_run,$@,$(GATE_LIST),kl_tb,1,$(GATE_ARGS) +TEST=apb)

# The smoke run with the interrupt forced to X, which the check must catch
gate-xprop-fail: $(GATE_NETLIST)
	@$(gate_need_models)
	$(call sim_run_fail,$@,$(GATE_LIST),kl_tb,1,$(GATE_ARGS) +define+KL_GATE_FORCE_X +TEST=smoke,control output irq is unknown)

# The smoke run with one bit of a DAT down beat forced to X, which the
# payload check must catch
gate-xprop-data-fail: $(GATE_NETLIST)
	@$(gate_need_models)
	$(call sim_run_fail,$@,$(GATE_LIST),kl_tb,1,$(GATE_ARGS) +define+KL_GATE_FORCE_DATA_X +TEST=smoke,DAT down flit of core 0 has 1 unknown bits (lowest bit 200 of 274))

# Sum the valid cycles whose payloads the runs checked, and fail on a channel
# that none of them reached, because its check then never ran
GATE_RUNS := gate-smoke gate-random gate-stash gate-apb

gate-payloads:
	@awk '/kl_chk_xprop: payloads checked in valid cycles: / { \
	    sub(/.*payloads checked in valid cycles: /, ""); n = split($$0, items, ", "); \
	    for (i = 1; i <= n; i++) { \
	      name = items[i]; count = items[i]; sub(/ [0-9]+$$/, "", name); sub(/.* /, "", count); \
	      if (!(name in cycles)) order[++channels] = name; cycles[name] += count } } \
	  END { \
	    if (channels == 0) { print "[gate] no payload counts in the run logs"; exit 1 } \
	    for (i = 1; i <= channels; i++) { \
	      printf "[gate] %s payload checked in %d valid cycles\n", order[i], cycles[order[i]]; \
	      if (cycles[order[i]] == 0) missing = missing " " order[i] } \
	    if (missing != "") { print "[gate] no payload checked on:" missing; exit 1 } }' \
	  $(foreach r,$(GATE_RUNS),$(BUILD)/sim/$(r)/run.log)

gate:
	@start=$$(date +%s); mkdir -p $(RESULT_DIR); \
	$(MAKE) --no-print-directory gate-netlist && \
	$(MAKE) --no-print-directory -k $(GATE_RUNS) gate-xprop-fail gate-xprop-data-fail; rc=$$?; \
	$(MAKE) --no-print-directory gate-payloads || rc=1; \
	echo "[gate] finished in $$(( $$(date +%s) - start )) s"; exit $$rc
