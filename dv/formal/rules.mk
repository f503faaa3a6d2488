# Formal proofs

# Each entry is name:proof file:task:wall-clock limit in seconds
FORMAL_PROOFS := \
  fifo-d1:fifo_order.sby:d1 \
  fifo-d2:fifo_order.sby:d2 \
  fifo-d3:fifo_order.sby:d3 \
  fifo-d5:fifo_order.sby:d5 \
  fifo-d8:fifo_order.sby:d8 \
  arb-n2:arb_bound.sby:n2 \
  arb-n5:arb_bound.sby:n5 \
  arb-n16:arb_bound.sby:n16 \
  fab-req-s1:fab_req.sby:s1 \
  fab-req-s2:fab_req.sby:s2 \
  fab-ursp-b1:fab_ursp.sby:b1 \
  fab-ursp-b2:fab_ursp.sby:b2 \
  fab-udat-b1:fab_udat.sby:b1 \
  fab-udat-b2:fab_udat.sby:b2 \
  apb:apb.sby: \
  stash-bmc:stash_order.sby:bmc:630 \
  stash-reach:stash_order.sby:reach:630

FORMAL_JOBS ?= 2

formal_field = $(word $(2),$(subst :, ,$(1)))
FORMAL_TARGETS := $(foreach p,$(FORMAL_PROOFS),formal-$(call formal_field,$(p),1))

$(foreach p,$(FORMAL_PROOFS),$(eval formal-$(call formal_field,$(p),1): ; \
  @FORMAL_LIMIT=$(or $(call formal_field,$(p),4),330) \
  dv/formal/run.sh $(call formal_field,$(p),1) $(call formal_field,$(p),2) '$(call formal_field,$(p),3)' $(BUILD)))

.PHONY: formal $(FORMAL_TARGETS)

# Run every proof, two at a time, then count the verdicts
formal:
	@rm -f $(BUILD)/formal/*.result
	@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $(FORMAL_TARGETS) || true
	@pass=0; fail=0; \
	for p in $(FORMAL_TARGETS); do \
	  name=$${p#formal-}; \
	  if [ -f $(BUILD)/formal/$$name.result ] && grep -q " PASS " $(BUILD)/formal/$$name.result; then \
	    pass=$$((pass + 1)); \
	  else \
	    fail=$$((fail + 1)); echo "[formal] failed: $$name"; \
	  fi; \
	done; \
	echo "[formal] $$pass proved, $$fail failed"; \
	[ $$fail -eq 0 ]
