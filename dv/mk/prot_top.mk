# PROTECTION AT THE TOP LEVEL
PROT_TOP_TESTS := prot_stage_each prot_ovp prot_sequence prot_short prot_global_order prot_random prot_during
TESTS += $(addprefix top_,$(PROT_TOP_TESTS))
$(foreach t,$(PROT_TOP_TESTS),$(eval top_$(t).top := tb_top))
$(foreach t,$(PROT_TOP_TESTS),$(eval top_$(t).f := dv/tb/tb_top.f))
$(foreach t,$(PROT_TOP_TESTS),$(eval top_$(t).args := +test=$(t)))
top_prot_sequence.builds := default
top_prot_random.args := +test=prot_random +seed=1
