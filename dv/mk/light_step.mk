# LOAD STEPS AROUND THE LIGHT-LOAD ENTRY
# The reduced build has no light load.
LIGHT_STEP_TESTS := light_step_offer light_step_after light_step_ack
TESTS += $(addprefix top_,$(LIGHT_STEP_TESTS))
$(foreach t,$(LIGHT_STEP_TESTS),$(eval top_$(t).top := tb_top))
$(foreach t,$(LIGHT_STEP_TESTS),$(eval top_$(t).f := dv/tb/tb_top.f))
$(foreach t,$(LIGHT_STEP_TESTS),$(eval top_$(t).args := +test=$(t)))
$(foreach t,$(LIGHT_STEP_TESTS),$(eval top_$(t).builds := default))
