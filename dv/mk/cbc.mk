# CUT PHASES UNDER A FORCED TURN-ON
CBC_TESTS := cbc_force_cut cbc_shed_cut
TESTS += $(addprefix top_,$(CBC_TESTS))
$(foreach t,$(CBC_TESTS),$(eval top_$(t).top := tb_top))
$(foreach t,$(CBC_TESTS),$(eval top_$(t).f := dv/tb/tb_top.f))
$(foreach t,$(CBC_TESTS),$(eval top_$(t).args := +test=$(t)))
top_cbc_shed_cut.builds := default
