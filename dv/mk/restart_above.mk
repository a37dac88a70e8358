# RESTART ABOVE THE BOOT TARGET AFTER A HICCUP
RESTART_ABOVE_TESTS := restart_above restart_above_loaded
TESTS += $(addprefix top_,$(RESTART_ABOVE_TESTS))
$(foreach t,$(RESTART_ABOVE_TESTS),$(eval top_$(t).top := tb_top))
$(foreach t,$(RESTART_ABOVE_TESTS),$(eval top_$(t).f := dv/tb/tb_top.f))
$(foreach t,$(RESTART_ABOVE_TESTS),$(eval top_$(t).args := +test=$(t)))
