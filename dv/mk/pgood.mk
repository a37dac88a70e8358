# POWER GOOD: ASSERTION DELAY, DEASSERTION FILTER AND IMMEDIATE DROPS
PGOOD_TESTS := pgood_delay pgood_step pgood_filter pgood_fault
TESTS += $(addprefix top_,$(PGOOD_TESTS))
$(foreach t,$(PGOOD_TESTS),$(eval top_$(t).top := tb_top))
$(foreach t,$(PGOOD_TESTS),$(eval top_$(t).f := dv/tb/tb_top.f))
$(foreach t,$(PGOOD_TESTS),$(eval top_$(t).args := +test=$(t)))
