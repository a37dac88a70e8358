# PROTECTION AT THE TOP LEVEL
PROT_TOP_TESTS := prot_stage_each prot_ovp prot_sequence prot_short prot_global_order prot_random prot_during
TESTS += $(addprefix top_,$(PROT_TOP_TESTS))
$(foreach t,$(PROT_TOP_TESTS),$(eval top_$(t).top := tb_top))
$(foreach t,$(PROT_TOP_TESTS),$(eval top_$(t).f := dv/tb/tb_top.f))
$(foreach t,$(PROT_TOP_TESTS),$(eval top_$(t).args := +test=$(t)))
top_prot_sequence.builds := default
top_prot_random.args := +test=prot_random +seed=1

# OTHER PLANT DRAWS
# The same tests on draws 1 and 2 of the bench plant (+plant), in the builds of each.
PROT_DRAW_TESTS := prot_short prot_random
TESTS += $(foreach t,$(PROT_DRAW_TESTS),top_$(t)_plant1 top_$(t)_plant2)
$(foreach t,$(PROT_DRAW_TESTS),$(foreach d,1 2,$(eval top_$(t)_plant$(d).top := tb_top)))
$(foreach t,$(PROT_DRAW_TESTS),$(foreach d,1 2,$(eval top_$(t)_plant$(d).f := dv/tb/tb_top.f)))
$(foreach t,$(PROT_DRAW_TESTS),$(foreach d,1 2,$(eval top_$(t)_plant$(d).args := $(top_$(t).args) +plant=$(d))))
$(foreach t,$(PROT_DRAW_TESTS),$(foreach d,1 2,$(eval top_$(t)_plant$(d).builds := $(top_$(t).builds))))
