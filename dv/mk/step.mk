# ONE-CYCLE LOAD STEPS ON THE LOWEST COUNT, WITHOUT THE ENGINE
STEP_TESTS := phm_step_share
TESTS += $(addprefix top_,$(STEP_TESTS))
$(foreach t,$(STEP_TESTS),$(eval top_$(t).top := tb_top))
$(foreach t,$(STEP_TESTS),$(eval top_$(t).f := dv/tb/tb_top.f))
$(foreach t,$(STEP_TESTS),$(eval top_$(t).args := +test=$(t)))
$(foreach t,$(STEP_TESTS),$(eval top_$(t).builds := min))
