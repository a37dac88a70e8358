# RANGE SET ON THE RESTART AND SEQUENCING PATHS
RESTART_RANGE_TESTS := restart_range_hiccup restart_range_clear
TESTS += $(addprefix top_,$(RESTART_RANGE_TESTS))
$(foreach t,$(RESTART_RANGE_TESTS),$(eval top_$(t).top := tb_top))
$(foreach t,$(RESTART_RANGE_TESTS),$(eval top_$(t).f := dv/tb/tb_top.f))
$(foreach t,$(RESTART_RANGE_TESTS),$(eval top_$(t).args := +test=$(t)))

# Rail 1 is not built in the reduced build.
TESTS += top_start_range_rail1
top_start_range_rail1.top := tb_top
top_start_range_rail1.f := dv/tb/tb_top.f
top_start_range_rail1.args := +test=start_range_rail1
top_start_range_rail1.builds := default
