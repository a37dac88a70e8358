# LOAD STEPS AROUND THE LIGHT-LOAD ENTRY
# The reduced build has no light load.
LIGHT_STEP_TESTS := light_step_offer light_step_after light_step_ack
TESTS += $(addprefix top_,$(LIGHT_STEP_TESTS))
$(foreach t,$(LIGHT_STEP_TESTS),$(eval top_$(t).top := tb_top))
$(foreach t,$(LIGHT_STEP_TESTS),$(eval top_$(t).f := dv/tb/tb_top.f))
$(foreach t,$(LIGHT_STEP_TESTS),$(eval top_$(t).args := +test=$(t)))
$(foreach t,$(LIGHT_STEP_TESTS),$(eval top_$(t).builds := default))

# OTHER PLANT DRAWS
# The same tests on draws 1 and 2 of the bench plant (+plant), in the builds of each.
LIGHT_STEP_DRAW_TESTS := light_step_after
TESTS += $(foreach t,$(LIGHT_STEP_DRAW_TESTS),top_$(t)_plant1 top_$(t)_plant2)
$(foreach t,$(LIGHT_STEP_DRAW_TESTS),$(foreach d,1 2,$(eval top_$(t)_plant$(d).top := tb_top)))
$(foreach t,$(LIGHT_STEP_DRAW_TESTS),$(foreach d,1 2,$(eval top_$(t)_plant$(d).f := dv/tb/tb_top.f)))
$(foreach t,$(LIGHT_STEP_DRAW_TESTS),$(foreach d,1 2,$(eval top_$(t)_plant$(d).args := $(top_$(t).args) +plant=$(d))))
$(foreach t,$(LIGHT_STEP_DRAW_TESTS),$(foreach d,1 2,$(eval top_$(t)_plant$(d).builds := $(top_$(t).builds))))
