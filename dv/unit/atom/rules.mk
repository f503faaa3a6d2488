# Far atomic unit tests

ATOM_TB_F := dv/unit/atom/atom.f

TEST_TARGETS += test-atom

.PHONY: test-atom vl-atom

test-atom:
	$(call sim_run,atom-boundary,$(ATOM_TB_F),tb_kl_atom,1,+TEST=boundary)
	$(call sim_run,atom-random,$(ATOM_TB_F),tb_kl_atom,2,+TEST=random)
	$(call sim_run,atom-reset,$(ATOM_TB_F),tb_kl_atom,3,+TEST=reset)
	$(call sim_run,atom-random-init,$(ATOM_TB_F),tb_kl_atom,4,$(call sim_random_init,kl_atom,4) +TEST=random)

# Same testbench in Verilator, for coverage
VL_TEST_TARGETS += vl-atom

vl-atom:
	$(call vl_run,vl-atom,$(ATOM_TB_F),tb_kl_atom,1,+TEST=boundary)
