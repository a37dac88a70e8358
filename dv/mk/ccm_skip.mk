# REST AT A SKIPPED PULSE IN FORCED CCM
CCM_SKIP_TESTS := ccm_skip_low ccm_skip_prebias
TESTS += $(addprefix top_,$(CCM_SKIP_TESTS))
$(foreach t,$(CCM_SKIP_TESTS),$(eval top_$(t).top := tb_top))
$(foreach t,$(CCM_SKIP_TESTS),$(eval top_$(t).f := dv/tb/tb_top.f))
$(foreach t,$(CCM_SKIP_TESTS),$(eval top_$(t).args := +test=$(t)))
