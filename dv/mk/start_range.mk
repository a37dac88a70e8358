# START ABOVE THE BOOT TARGET ON THE RANGE SET
START_RANGE_TESTS := start_range_1ph start_range_2ph start_range_8ph start_range_light
TESTS += $(addprefix top_,$(START_RANGE_TESTS))
$(foreach t,$(START_RANGE_TESTS),$(eval top_$(t).top := tb_top))
$(foreach t,$(START_RANGE_TESTS),$(eval top_$(t).f := dv/tb/tb_top.f))
$(foreach t,$(START_RANGE_TESTS),$(eval top_$(t).args := +test=$(t)))
