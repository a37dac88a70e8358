# TARGET WRITES IN THE LIGHT-LOAD WAIT AND KEEP REQUESTS AT AN EVENT EXIT
REVIEW_LATE_TESTS := review_target_wait review_keep_exit
TESTS += $(addprefix top_,$(REVIEW_LATE_TESTS))
$(foreach t,$(REVIEW_LATE_TESTS),$(eval top_$(t).top := tb_top))
$(foreach t,$(REVIEW_LATE_TESTS),$(eval top_$(t).f := dv/tb/tb_top.f))
$(foreach t,$(REVIEW_LATE_TESTS),$(eval top_$(t).args := +test=$(t)))
top_review_target_wait.builds := default
top_review_keep_exit.builds := default
