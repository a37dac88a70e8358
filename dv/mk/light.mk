# RESTART NEAR LIGHT LOAD AND KEEP PRELOADS IN TRANSIENT EVENTS
LIGHT_TESTS := light_restart light_keep_event
TESTS += $(addprefix top_,$(LIGHT_TESTS))
$(foreach t,$(LIGHT_TESTS),$(eval top_$(t).top := tb_top))
$(foreach t,$(LIGHT_TESTS),$(eval top_$(t).f := dv/tb/tb_top.f))
$(foreach t,$(LIGHT_TESTS),$(eval top_$(t).args := +test=$(t)))
top_light_restart.builds := default
top_light_keep_event.builds := default
