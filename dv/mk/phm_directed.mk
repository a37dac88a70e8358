# PHASE MANAGER AND BALANCE, DIRECTED TOP-LEVEL TESTS
PHM_DIRECTED_TESTS := phm_balance phm_balance_derate phm_balance_weight phm_balance_gain7 \
  phm_balance_gain7_filtered phm_add_drop phm_two_rails phm_add_period phm_light_load
TESTS += $(addprefix top_,$(PHM_DIRECTED_TESTS))
$(foreach t,$(PHM_DIRECTED_TESTS),$(eval top_$(t).top := tb_top))
$(foreach t,$(PHM_DIRECTED_TESTS),$(eval top_$(t).f := dv/tb/tb_top.f))
$(foreach t,$(PHM_DIRECTED_TESTS),$(eval top_$(t).args := +test=$(t)))
top_phm_balance_derate.builds := default
top_phm_balance_weight.builds := default
