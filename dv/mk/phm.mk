# PHASE ADD AND DROP, LIGHT LOAD AND CURRENT BALANCE AT THE TOP LEVEL
PHM_TESTS := phm_slow_ramp phm_fast_ramp phm_range16 phm_range8x2 phm_drop_unload \
  phm_freq_add phm_light bal_target bal_derate bal_weight
TESTS += $(addprefix top_,$(PHM_TESTS))
$(foreach t,$(PHM_TESTS),$(eval top_$(t).top := tb_top))
$(foreach t,$(PHM_TESTS),$(eval top_$(t).f := dv/tb/tb_top.f))
$(foreach t,$(PHM_TESTS),$(eval top_$(t).args := +test=$(t)))
