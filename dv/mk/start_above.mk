# SOFT START ABOVE THE BOOT TARGET
START_ABOVE_TESTS := start_above_boot start_above_loaded
TESTS += $(addprefix top_,$(START_ABOVE_TESTS))
$(foreach t,$(START_ABOVE_TESTS),$(eval top_$(t).top := tb_top))
$(foreach t,$(START_ABOVE_TESTS),$(eval top_$(t).f := dv/tb/tb_top.f))
$(foreach t,$(START_ABOVE_TESTS),$(eval top_$(t).args := +test=$(t)))
