# FALLING TARGET FROM LIGHT LOAD
# The reduced build has no light load, so the case cannot be made there.
LIGHT_FALL_TESTS := light_fall_idle light_fall_armed light_fall_loaded light_fall_rail1 \
  light_fall_small
TESTS += $(addprefix top_,$(LIGHT_FALL_TESTS))
$(foreach t,$(LIGHT_FALL_TESTS),$(eval top_$(t).top := tb_top))
$(foreach t,$(LIGHT_FALL_TESTS),$(eval top_$(t).f := dv/tb/tb_top.f))
$(foreach t,$(LIGHT_FALL_TESTS),$(eval top_$(t).args := +test=$(t)))
$(foreach t,$(LIGHT_FALL_TESTS),$(eval top_$(t).builds := default))

# The same tests on draws 1 and 2 of the bench plant (+plant).
LIGHT_FALL_DRAW_TESTS := light_fall_idle light_fall_armed
TESTS += $(foreach t,$(LIGHT_FALL_DRAW_TESTS),top_$(t)_plant1 top_$(t)_plant2)
$(foreach t,$(LIGHT_FALL_DRAW_TESTS),$(foreach d,1 2,$(eval top_$(t)_plant$(d).top := tb_top)))
$(foreach t,$(LIGHT_FALL_DRAW_TESTS),$(foreach d,1 2,$(eval top_$(t)_plant$(d).f := dv/tb/tb_top.f)))
$(foreach t,$(LIGHT_FALL_DRAW_TESTS),$(foreach d,1 2,$(eval top_$(t)_plant$(d).args := +test=$(t) +plant=$(d))))
$(foreach t,$(LIGHT_FALL_DRAW_TESTS),$(foreach d,1 2,$(eval top_$(t)_plant$(d).builds := default)))
