# CURRENT SAMPLES OF CUT PULSES AND OF A DEAD-TIME COMMIT AT THE LEADING EDGE
SAMPLE_CHECK_TESTS := sample_blank_cut sample_dead_commit
TESTS += $(addprefix top_,$(SAMPLE_CHECK_TESTS))
$(foreach t,$(SAMPLE_CHECK_TESTS),$(eval top_$(t).top := tb_top))
$(foreach t,$(SAMPLE_CHECK_TESTS),$(eval top_$(t).f := dv/tb/tb_top.f))
$(foreach t,$(SAMPLE_CHECK_TESTS),$(eval top_$(t).args := +test=$(t)))
$(foreach t,$(SAMPLE_CHECK_TESTS),$(eval top_$(t).builds := default))
