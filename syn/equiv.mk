# Equivalence of the unit netlists of the layout against their RTL

# Units of the layout, defined by its rules
EQUIV_UNITS = $(PNR_UNITS)
EQUIV_CLOCKS := clk

# Netlist of a unit: routed by default, or with EQUIV_SOURCE=synth the one
# that the proof's own synthesis writes, as synth-unit-UNIT does.
# EQUIV_NETLIST names any other file for one unit.
EQUIV_SOURCE ?= pnr
EQUIV_NETLIST ?=
equiv_pnr_netlist = $(BUILD)/pnr/$(1)/results/asap7/$(1)/base/6_final.v
equiv_synth_netlist = $(BUILD)/equiv/$(1)/in/synth/$(1).v
equiv_netlist = $(if $(EQUIV_NETLIST),$(EQUIV_NETLIST),$(call equiv_$(EQUIV_SOURCE)_netlist,$(1)))

.PHONY: equiv

equiv-%:
	$(call equiv_run,$*,rtl/kl_slice.f,$*,$(call build_params,$(SLICE_BUILD)),$(SLICE_SDC),$(call equiv_netlist,$*),$(EQUIV_CLOCKS))

# Prove every unit, one at a time, and list those that are not proved with
# the verdict of each. A proof that runs out of its budget is not proved.
equiv:
	@[ -n "$(strip $(EQUIV_UNITS))" ] || { echo "[equiv] no units: the layout rules define PNR_UNITS"; exit 1; }
	@pass=0; fail=0; failed=; \
	for unit in $(EQUIV_UNITS); do \
	  if $(MAKE) --no-print-directory equiv-$$unit; then pass=$$((pass + 1)); \
	  else fail=$$((fail + 1)); failed="$$failed $$unit"; fi; \
	done; \
	for unit in $$failed; do \
	  result=$(BUILD)/equiv/$$unit/result.txt; \
	  if [ -s $$result ]; then echo "[equiv] $$unit: $$(cut -d' ' -f4- $$result)"; \
	  else echo "[equiv] $$unit: stopped before the proof, see the output above"; fi; \
	done; \
	echo "[equiv] $$pass units equivalent, $$fail not proved$${failed:+:$$failed}"; \
	[ $$fail -eq 0 ]
