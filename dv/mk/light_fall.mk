# FALLING TARGET FROM LIGHT LOAD WITH NO LOAD
# The reduced build has no light load, so the case cannot be made there.
LIGHT_FALL_TESTS := light_fall_idle light_fall_armed
TESTS += $(addprefix top_,$(LIGHT_FALL_TESTS))
$(foreach t,$(LIGHT_FALL_TESTS),$(eval top_$(t).top := tb_top))
$(foreach t,$(LIGHT_FALL_TESTS),$(eval top_$(t).f := dv/tb/tb_top.f))
$(foreach t,$(LIGHT_FALL_TESTS),$(eval top_$(t).args := +test=$(t)))
$(foreach t,$(LIGHT_FALL_TESTS),$(eval top_$(t).builds := default))
