# DEAD-TIME COMMITS WHILE BOTH RAILS RUN
DEAD_TESTS := dead_commit
TESTS += $(addprefix top_,$(DEAD_TESTS))
$(foreach t,$(DEAD_TESTS),$(eval top_$(t).top := tb_top))
$(foreach t,$(DEAD_TESTS),$(eval top_$(t).f := dv/tb/tb_top.f))
$(foreach t,$(DEAD_TESTS),$(eval top_$(t).args := +test=$(t) +seed=1))
