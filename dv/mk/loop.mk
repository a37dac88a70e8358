# LINEAR LOOP TESTS
LOOP_TESTS := swap_wrap
TESTS += $(addprefix top_,$(LOOP_TESTS))
$(foreach t,$(LOOP_TESTS),$(eval top_$(t).top := tb_top))
$(foreach t,$(LOOP_TESTS),$(eval top_$(t).f := dv/tb/tb_top.f))
$(foreach t,$(LOOP_TESTS),$(eval top_$(t).args := +test=$(t)))
