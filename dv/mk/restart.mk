# RESTART INTO A CHARGED AND LOADED OUTPUT
RESTART_TESTS := restart_loaded
TESTS += $(addprefix top_,$(RESTART_TESTS))
$(foreach t,$(RESTART_TESTS),$(eval top_$(t).top := tb_top))
$(foreach t,$(RESTART_TESTS),$(eval top_$(t).f := dv/tb/tb_top.f))
$(foreach t,$(RESTART_TESTS),$(eval top_$(t).args := +test=$(t)))
