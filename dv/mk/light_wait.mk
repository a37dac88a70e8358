# TARGET WRITES IN THE LIGHT-LOAD WAIT AND KEEP REQUESTS AT AN EVENT EXIT
LIGHT_WAIT_TESTS := light_target_wait light_keep_exit
TESTS += $(addprefix top_,$(LIGHT_WAIT_TESTS))
$(foreach t,$(LIGHT_WAIT_TESTS),$(eval top_$(t).top := tb_top))
$(foreach t,$(LIGHT_WAIT_TESTS),$(eval top_$(t).f := dv/tb/tb_top.f))
$(foreach t,$(LIGHT_WAIT_TESTS),$(eval top_$(t).args := +test=$(t)))
top_light_target_wait.builds := default
top_light_keep_exit.builds := default
