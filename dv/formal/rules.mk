# Formal proofs

# Each entry is name:proof file:task:wall-clock limit in seconds. The long
# proofs come first so that two jobs share the run evenly.
FORMAL_PROOFS := \
  stash-bmc:stash_order.sby:bmc:630 \
  stash-reach:stash_order.sby:reach:630 \
  evb-bmc:evb_once.sby:bmc:420 \
  evb-reach:evb_once.sby:reach:420 \
  trk-chain-order:trk_chain.sby:order:330 \
  trk-chain-serial:trk_chain.sby:serial:330 \
  trk-chain-wake:trk_chain.sby:wake:330 \
  trk-pool:trk_pool.sby::330 \
  trk-entry-bound:trk_entry.sby:bound:600 \
  trk-entry-atomic:trk_entry.sby:atomic:600 \
  trk-entry-cover:trk_entry.sby:cover:150 \
  trk-entry-safe:trk_entry.sby:safe:150 \
  trk-chain-pool:trk_chain.sby:pool:240 \
  trk-chain-cover:trk_chain.sby:cover:240 \
  trk-chain-class:trk_chain.sby:class:240 \
  trk-port-s0:trk_port.sby:s0:330 \
  trk-port-s1:trk_port.sby:s1:330 \
  mbw-arb-order-bmc:mgnt.sby:order_bmc:330 \
  mbw-arb-grant:mgnt.sby:grant:330 \
  mbw-lo:mbw.sby:lo:330 \
  mbw-hi:mbw.sby:hi:330 \
  mbw-arb-hold:mgnt.sby:hold:330 \
  mbw-arb-order:mgnt.sby:order:330 \
  mbw-arb-classes:mgnt.sby:classes:330 \
  mbw-arb-classes-bmc:mgnt.sby:classes_bmc:330 \
  dir-pipe:dir_pipe.sby:prove:150 \
  dir-reach:dir_pipe.sby:reach:150 \
  dir-fin:dir_fin.sby::150 \
  fifo-d1:fifo_order.sby:d1:330 \
  fifo-d2:fifo_order.sby:d2:330 \
  fifo-d3:fifo_order.sby:d3:330 \
  fifo-d5:fifo_order.sby:d5:330 \
  fifo-d8:fifo_order.sby:d8:330 \
  arb-n2:arb_bound.sby:n2:330 \
  arb-n5:arb_bound.sby:n5:330 \
  arb-n16:arb_bound.sby:n16:330 \
  fab-req-s1:fab_req.sby:s1:330 \
  fab-req-s2:fab_req.sby:s2:330 \
  fab-ursp-b1:fab_ursp.sby:b1:330 \
  fab-ursp-b2:fab_ursp.sby:b2:330 \
  fab-udat-b1:fab_udat.sby:b1:630 \
  fab-udat-b2:fab_udat.sby:b2:630 \
  apb:apb.sby::330 \
  atom-ops:atom_ops.sby::120

FORMAL_JOBS ?= 2

# An empty task field stands as '-', so the later fields keep their place
formal_field = $(word $(2),$(subst :, ,$(subst ::,:-:,$(1))))
FORMAL_TARGETS := $(foreach p,$(FORMAL_PROOFS),formal-$(call formal_field,$(p),1))

$(foreach p,$(FORMAL_PROOFS),$(eval formal-$(call formal_field,$(p),1): ; \
  @FORMAL_LIMIT=$(or $(call formal_field,$(p),4),330) \
  dv/formal/run.sh $(call formal_field,$(p),1) $(call formal_field,$(p),2) '$(filter-out -,$(call formal_field,$(p),3))' $(BUILD)))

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
	$(call took,formal); \
	echo "[formal] $$pass proved, $$fail failed"; \
	[ $$fail -eq 0 ]
