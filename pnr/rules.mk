# Layout of the slice units

# Units in the order of their size, smallest first. The reset synchronizer
# of the slice is left out: it is a library wrapper of two registers whose
# input is the asynchronous block reset, which has no budget at this level.
PNR_UNITS := kl_aux_arb kl_scrub kl_mbw kl_qos kl_mnt_walk kl_axim kl_stq kl_ingress \
  kl_sregs kl_repl kl_pipe kl_snp kl_data kl_evb kl_dout kl_tag kl_trk
PNR_CONFIG := pnr/config.mk
PNR_SDC := pnr/units.sdc
PNR_TARGETS := $(addprefix pnr-,$(PNR_UNITS))
PNR_RTL := $(wildcard rtl/include/*.vh rtl/lib/*.v rtl/slice/*.v)

pnr_netlist = $(BUILD)/synth/unit-$(1)/$(1).v

.PHONY: pnr pnr-summary $(PNR_TARGETS)

# Synthesize a unit when its netlist is older than the RTL. The layout takes
# the netlist even where the synthesis estimate misses the clock, because the
# layout is judged on its own.
$(foreach u,$(PNR_UNITS),$(eval $(call pnr_netlist,$(u)): $(PNR_RTL) ; \
  -@$$(MAKE) --no-print-directory synth-unit-$(u)))

$(foreach u,$(PNR_UNITS),$(eval pnr-$(u): $(call pnr_netlist,$(u))))

$(PNR_TARGETS): pnr-%:
	$(call pnr_run,$*,$(call pnr_netlist,$*),$(PNR_CONFIG),$(PNR_SDC))
	@python3 pnr/summary.py $(BUILD)/pnr $*

# Lay out every unit, one at a time, then judge them together
pnr:
	@$(MAKE) --no-print-directory -k $(PNR_TARGETS) || true
	@python3 pnr/summary.py $(BUILD)/pnr $(PNR_UNITS)

pnr-summary:
	@python3 pnr/summary.py $(BUILD)/pnr $(PNR_UNITS)
