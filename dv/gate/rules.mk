# Netlist runs of the smallest build, outside CI

GATE_PARAMS := $(call build_params,$(filter s1:%,$(BUILDS)))
GATE_NETLIST := $(BUILD)/synth/gate-s1/kl_llc.v
GATE_LIST := dv/gate/kl_gate.f
GATE_RTL := $(wildcard rtl/include/*.vh rtl/lib/*.v rtl/slice/*.v rtl/top/*.v)

# Units whose ports the slice probes read stay whole in the netlist
GATE_KEEP := kl_ingress kl_pipe kl_trk

GATE_ARGS = $(GATE_PARAMS) +define+KL_GATE $(call gate_sim_opts,$(GATE_NETLIST))

.PHONY: gate gate-netlist gate-smoke gate-random gate-xprop-fail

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

# The smoke run with the interrupt forced to X, which the check must catch
gate-xprop-fail: $(GATE_NETLIST)
	@$(gate_need_models)
	$(call sim_run_fail,$@,$(GATE_LIST),kl_tb,1,$(GATE_ARGS) +define+KL_GATE_FORCE_X +TEST=smoke,control output irq is unknown)

gate:
	@start=$$(date +%s); mkdir -p $(RESULT_DIR); \
	$(MAKE) --no-print-directory gate-netlist && \
	$(MAKE) --no-print-directory -k gate-smoke gate-random gate-xprop-fail; rc=$$?; \
	echo "[gate] finished in $$(( $$(date +%s) - start )) s"; exit $$rc
